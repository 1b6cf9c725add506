// Error-path tests of the slice

#include <memory>

#include "ehn_tb_watchdog.h"

namespace ehn {

namespace {

// Memory error responses and poison, passed through to the requesters
struct MemErrorsTest : StepTest {
  std::map<uint64_t, std::pair<int, uint8_t>> forced;  // line: RespErr and transient poison
  bool random_faults = true;
  Rng faults{1};
  uint64_t injected = 0;
  uint64_t lines[8] = {};

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    cfg.allow_irq = true;
    log_mem_reads = true;
    faults = Rng(cfg.seed * 1009);
    for (int k = 0; k < 8; k++) lines[k] = spare_line(cfg, k);
  }

  void memory_read(Env&, uint64_t line, uint32_t, DatFlit* d) override {
    int err = -1;
    uint8_t poison = 0;
    auto it = forced.find(line);
    if (it != forced.end()) {
      err = it->second.first;
      poison = it->second.second;
    } else if (random_faults) {
      uint32_t pick = faults.below(100);
      if (pick < 3) {
        err = ERR_DERR;
      } else if (pick < 5) {
        err = ERR_NDERR;
      } else if (pick < 7) {
        err = ERR_OK;
        poison = (uint8_t)(1u << faults.below(8));
      } else if (pick < 9) {
        err = ERR_DERR;
        poison = (uint8_t)(faults.next() & faults.next());
      }
    }
    if (err < 0) return;
    injected++;
    for (int b = 0; b < 2; b++) {
      d[b].resp_err = std::max((int)d[b].resp_err, err);
      d[b].poison |= poison >> (4 * b) & 0xf;
    }
  }

  // Directed read of one line
  void read(Requester* r, int op, uint64_t line, bool ack) {
    act("", [r, op, line, ack](Env&) {
      if (r->issue(op, line, ack, 0) < 0) fail("directed %s of line %llx not issued", req_op_name(op), (unsigned long long)line);
    });
    wait_quiet();
  }

  void expect_memory_poison(uint64_t line, uint8_t poison) {
    then("", clean_step({line}));
    act("", [line, poison](Env& e) {
      if (e.mem->poison(line) != poison)
        fail("memory line %llx holds poison %02x, expected %02x", (unsigned long long)line, e.mem->poison(line),
             poison);
    });
  }

  void build(Env& env) override {
    // Poison granules of lines 0 and 1 in memory
    env.mem->poison(lines[0]) = 0x20;
    env.mem->poison(lines[1]) = 0x09;

    prologue(30000);
    act("random phase over; checking the memory error record", [this](Env& e) {
      note("%llu memory reads with an error or poison, %llu checked at the requesters",
           (unsigned long long)mem_reads_bad, (unsigned long long)mem_reads_checked);
      if (!first_mem_error_seen) fail("no memory read carried an error");
      expect_record(e, EHN_ERR_SRC_MEM, EHN_ERR_SEV_UNCORR, true, e.line_addr(first_mem_error_line), 0, 0);
      random_faults = false;
      first_mem_error_seen = false;
    });
    wait_apb();

    Requester* i0 = env.rni[0].get();
    Requester* i1 = env.rni[1].get();
    Requester* f0 = env.rnf[0].get();
    Requester* f1 = env.rnf[1].get();
    Requester* f2 = env.rnf[2].get();
    Requester* f3 = env.rnf[3].get();

    act("directed: poisoned memory lines read by RN-I and RN-F", [](Env&) {});
    read(i0, REQ_READ_ONCE, lines[0], false);
    read(f0, REQ_READ_SHARED, lines[0], true);
    read(f0, REQ_EVICT, lines[0], false);

    // Clear the poison with a full store, then write the line back clean
    read(f1, REQ_READ_UNIQUE, lines[1], true);
    act("", [f1, this](Env&) { f1->store(lines[1], true); });
    read(f1, REQ_WRITE_BACK_FULL, lines[1], false);
    expect_memory_poison(lines[1], 0);

    // Keep the poisoned granule through a partial store and write it back poisoned
    read(f2, REQ_READ_UNIQUE, lines[0], true);
    act("", [f2, this](Env&) {
      if (!(f2->cache().count(lines[0]) && f2->cache().at(lines[0]).poison == 0x20))
        fail("RN-F 2 does not hold line %llx with granule 5 poisoned", (unsigned long long)lines[0]);
      f2->store(lines[0], false);
    });
    read(f2, REQ_WRITE_BACK_FULL, lines[0], false);
    expect_memory_poison(lines[0], 0x20);

    // Write poisoned data from an I/O requester
    act("directed: poisoned write data", [i1, this](Env&) {
      int id = i1->issue(REQ_WRITE_UNIQUE_FULL, lines[2], false, 0);
      if (id < 0) {
        fail("WriteUniqueFull not issued");
        return;
      }
      i1->set_write_poison(id, 0x42);
    });
    wait_quiet();
    expect_memory_poison(lines[2], 0x42);
    read(i1, REQ_READ_ONCE, lines[2], false);

    auto ptl_mask = std::make_shared<uint64_t>(0);
    act("", [i1, ptl_mask, this](Env&) {
      int id = i1->issue(REQ_WRITE_UNIQUE_PTL, lines[3], true, 0);
      if (id < 0) {
        fail("WriteUniquePtl not issued");
        return;
      }
      i1->set_write_poison(id, 0xff);
      *ptl_mask = i1->txn(id)->wmask;
    });
    wait_quiet();
    then("", clean_step({lines[3]}));
    act("", [ptl_mask, this](Env& e) {
      uint8_t want = (uint8_t)granules_touched(*ptl_mask);
      if (e.mem->poison(lines[3]) != want)
        fail("memory line %llx holds poison %02x after a partial write with poisoned granules %02x",
             (unsigned long long)lines[3], e.mem->poison(lines[3]), want);
    });

    // Answer with NDERR, with poison under OK, and with DERR alone
    act("directed: memory error responses", [this](Env&) {
      forced[lines[4]] = {ERR_NDERR, 0};
      forced[lines[5]] = {ERR_OK, 0x81};
      forced[lines[6]] = {ERR_DERR, 0};
    });
    read(i0, REQ_READ_NO_SNP, lines[4], false);
    read(f3, REQ_READ_SHARED, lines[5], true);
    read(f3, REQ_EVICT, lines[5], false);
    read(f3, REQ_READ_UNIQUE, lines[6], true);
    read(f3, REQ_EVICT, lines[6], false);
    act("", [this](Env& e) {
      if (!first_mem_error_seen) {
        fail("no directed memory read carried an error");
        return;
      }
      expect_record(e, EHN_ERR_SRC_MEM, EHN_ERR_SEV_UNCORR, true, e.line_addr(first_mem_error_line), 0, 0);
    });
    wait_apb();
    epilogue();
  }

  void report(Env& env) override {
    note("%llu memory reads faulted by the model, %llu reads with an error or poison, %llu checked at the requesters, "
         "%llu poisoned memory writes",
         (unsigned long long)injected, (unsigned long long)mem_reads_bad, (unsigned long long)mem_reads_checked,
         (unsigned long long)env.mem->poisoned_writes);
    if (env.mem->poisoned_writes == 0) fail("no poisoned write data reached memory");
  }
};

// Inbound parity errors: header errors drop the flit, data-only errors poison the granule
struct LinkParityTest : StepTest {
  uint64_t lines[8] = {};
  int corrupt_write_src = -1;  // node whose next write-data beat 1 gets a data parity error
  int corrupt_read_txn = -1;   // memory read TxnID whose beat 0 gets a data parity error
  bool corrupt_next_mem_read = false;
  int dup_ack_rn = -1;
  int dup_txn = -1;
  int write_dbid = -1, read_dbid = -1, ack_dbid = -1;
  uint8_t read_poison = 0;
  int read_err = -1;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    cfg.allow_irq = true;
    for (int k = 0; k < 8; k++) lines[k] = spare_line(cfg, k);
  }

  void read_checked(Env& env, Requester& r, const Txn& t) override {
    if (t.line == lines[5]) {
      read_dbid = t.dbid;
      read_poison = t.rpoison;
      read_err = t.rerr;
    }
    // Send a copy of the CompAck with a bad parity bit ahead of the real one
    if ((int)r.node_id == dup_ack_rn && t.exp_comp_ack) {
      RspFlit a;
      a.tgt_id = env.cfg.slice_nid;
      a.src_id = r.node_id;
      a.txn_id = t.dbid;
      a.opcode = RSP_COMP_ACK;
      env.send(CH_RSP, a.pack(), 1);
      ack_dbid = t.dbid;
      dup_ack_rn = -1;
    }
  }

  void start(Env& env) override {
    env.corrupt_in = [this, &env](Chan ch, const Bits& payload) -> uint32_t {
      if (ch != CH_DAT) return 0;
      DatFlit f = DatFlit::unpack(payload);
      if (corrupt_write_src >= 0 && (int)f.src_id == corrupt_write_src && f.opcode == DAT_NON_COPY_BACK_WR_DATA &&
          f.data_id == 1) {
        corrupt_write_src = -1;
        write_dbid = f.txn_id;
        return 1u << 2;
      }
      if (corrupt_next_mem_read && f.src_id == env.cfg.mem_nid && f.opcode == DAT_COMP_DATA && f.data_id == 0) {
        corrupt_next_mem_read = false;
        corrupt_read_txn = f.txn_id;
        return 1u << 1;
      }
      return 0;
    };
    StepTest::start(env);
  }

  void build(Env& env) override {
    uint32_t rnf0 = env.cfg.rnf_base, rnf1 = env.cfg.rnf_base + 1, rni0 = env.cfg.rni_base;
    const uint32_t link = EHN_ERR_SRC_LINK;
    const uint32_t all_info = ~0u;
    prologue(6000);

    // Copy a request with a header error, so that only the original is served
    act("REQ header error on a duplicate request", [this, rni0](Env& e) {
      Requester* i0 = e.rni[0].get();
      int id = i0->issue(REQ_READ_ONCE, lines[0], false, 0);
      if (id < 0) {
        fail("ReadOnce not issued");
        return;
      }
      ReqFlit q;
      q.tgt_id = e.cfg.slice_nid;
      q.src_id = rni0;
      q.txn_id = id;
      q.opcode = REQ_READ_ONCE;
      q.addr = e.line_addr(lines[0]);
      e.send(CH_REQ, q.pack(), 1u << 1);
      dup_txn = id;
    });
    wait_quiet();
    wait_cycles(50);
    act("", [this, link, all_info](Env& e) {
      expect_record(e, link, EHN_ERR_SEV_FATAL, true, e.line_addr(lines[0]), all_info,
                    0x2u << EHN_LINK_INFO_REQ_SHIFT | (uint32_t)dup_txn << EHN_LINK_INFO_TXN_SHIFT);
    });
    wait_apb();

    // Send an untracked write with chunk 0 bad. A reply would reach RN-F 0 as unexpected.
    act("REQ header error on an untracked write", [this, rnf0](Env& e) {
      ReqFlit q;
      q.tgt_id = e.cfg.slice_nid;
      q.src_id = rnf0;
      q.txn_id = 0xee;
      q.opcode = REQ_WRITE_UNIQUE_FULL;
      q.addr = e.line_addr(lines[1]);
      e.send(CH_REQ, q.pack(), 1u << 0);
    });
    wait_quiet();
    wait_cycles(300);
    act("", [this, link, all_info](Env& e) {
      expect_record(e, link, EHN_ERR_SEV_FATAL, true, e.line_addr(lines[1]), all_info,
                    0x1u << EHN_LINK_INFO_REQ_SHIFT | 0xeeu << EHN_LINK_INFO_TXN_SHIFT);
    });
    wait_apb();

    // Send header errors on RSP to an unowned TxnID and on a copy of a CompAck
    act("RSP header errors", [rnf1](Env& e) {
      RspFlit a;
      a.tgt_id = e.cfg.slice_nid;
      a.src_id = rnf1;
      a.txn_id = 0x55;
      a.opcode = RSP_COMP_ACK;
      e.send(CH_RSP, a.pack(), 1);
    });
    wait_cycles(300);
    act("", [link, all_info](Env& e) {
      expect_record(e, link, EHN_ERR_SEV_FATAL, true, 0, all_info,
                    0x1u << EHN_LINK_INFO_RSP_SHIFT | 0x55u << EHN_LINK_INFO_TXN_SHIFT);
    });
    wait_apb();
    act("", [this, rnf1](Env& e) {
      dup_ack_rn = (int)rnf1;
      e.rnf[1]->issue(REQ_READ_SHARED, lines[2], true, 0);
    });
    wait_quiet();
    wait_cycles(50);
    act("", [this, link, all_info](Env& e) {
      if (ack_dbid < 0) {
        fail("no CompAck copy was sent");
        return;
      }
      expect_record(e, link, EHN_ERR_SEV_FATAL, true, 0, all_info,
                    0x1u << EHN_LINK_INFO_RSP_SHIFT | (uint32_t)ack_dbid << EHN_LINK_INFO_TXN_SHIFT);
    });
    wait_apb();
    read_rnf_evict(1, 2);

    // Send DAT to an unowned TxnID with chunk 5 bad
    act("DAT header error", [rnf1](Env& e) {
      DatFlit d;
      d.tgt_id = e.cfg.slice_nid;
      d.src_id = rnf1;
      d.txn_id = 0x56;
      d.opcode = DAT_SNP_RESP_DATA;
      d.resp = RESP_I_PD;
      d.be = 0xffffffffu;
      e.send(CH_DAT, d.pack(), 1u << 5);
    });
    wait_cycles(300);
    act("", [link, all_info](Env& e) {
      expect_record(e, link, EHN_ERR_SEV_FATAL, true, 0, all_info,
                    0x20u << EHN_LINK_INFO_DAT_SHIFT | 0x56u << EHN_LINK_INFO_TXN_SHIFT);
    });
    wait_apb();

    // Send two header errors, of which the second only counts
    act("two header errors in one record", [rnf1](Env& e) {
      for (uint32_t txn : {0x57u, 0x58u}) {
        RspFlit a;
        a.tgt_id = e.cfg.slice_nid;
        a.src_id = rnf1;
        a.txn_id = txn;
        a.opcode = RSP_COMP_ACK;
        e.send(CH_RSP, a.pack(), 1);
      }
    });
    wait_cycles(300);
    act("", [link](Env& e) {
      e.apb.push_check(EHN_ERR_STATUS(link), EHN_ERR_STATUS_OVF_MASK << EHN_ERR_STATUS_OVF_SHIFT,
                       1u << EHN_ERR_STATUS_OVF_SHIFT);
      expect_record(e, link, EHN_ERR_SEV_FATAL, true, 0, EHN_LINK_INFO_TXN_MASK << EHN_LINK_INFO_TXN_SHIFT,
                    0x57u << EHN_LINK_INFO_TXN_SHIFT);
    });
    wait_apb();

    // Corrupt a data chunk of write data, so granule 6 reaches memory poisoned
    act("DAT data error in write data", [this, rni0](Env& e) {
      corrupt_write_src = (int)rni0;
      if (e.rni[0]->issue(REQ_WRITE_UNIQUE_FULL, lines[4], false, 0) < 0) fail("WriteUniqueFull not issued");
    });
    wait_quiet();
    then("", clean_step({lines[4]}));
    act("", [this, link, all_info](Env& e) {
      if (write_dbid < 0) {
        fail("the write data was not corrupted");
        return;
      }
      if (e.mem->poison(lines[4]) != 0x40)
        fail("memory line %llx holds poison %02x after a data parity error in granule 6, expected 40",
             (unsigned long long)lines[4], e.mem->poison(lines[4]));
      expect_record(e, link, EHN_ERR_SEV_UNCORR, true, 0, all_info,
                    0x4u << EHN_LINK_INFO_DAT_SHIFT | (uint32_t)write_dbid << EHN_LINK_INFO_TXN_SHIFT);
    });
    wait_apb();

    // Corrupt a data chunk of memory data, so the reader sees granule 1 poisoned
    act("DAT data error in memory data", [this](Env& e) {
      corrupt_next_mem_read = true;
      if (e.rni[1]->issue(REQ_READ_ONCE, lines[5], false, 0) < 0) fail("ReadOnce not issued");
    });
    wait_quiet();
    act("", [this, link, all_info](Env& e) {
      if (corrupt_read_txn < 0 || read_dbid < 0) {
        fail("the memory data was not corrupted or not delivered");
        return;
      }
      if (read_poison != 0x02 || severity(read_err) < severity(ERR_DERR))
        fail("read of line %llx after a data parity error in granule 1: poison %02x RespErr %d, expected 02 and DERR",
             (unsigned long long)lines[5], read_poison, read_err);
      if (corrupt_read_txn != read_dbid)
        fail("memory data TxnID %02x, CompData DBID %02x", corrupt_read_txn, read_dbid);
      expect_record(e, link, EHN_ERR_SEV_UNCORR, true, 0, all_info,
                    0x2u << EHN_LINK_INFO_DAT_SHIFT | (uint32_t)corrupt_read_txn << EHN_LINK_INFO_TXN_SHIFT);
    });
    wait_apb();

    act("random traffic resumes", [this](Env& e) { traffic(e, true); });
    wait_cycles(5000);
    epilogue();
  }

  void read_rnf_evict(int rn, int k) {
    act("", [this, rn, k](Env& e) {
      Requester& r = *e.rnf[rn];
      if (r.state_of(lines[k]) != LS_I) r.issue(REQ_EVICT, lines[k], false, 0);
    });
    wait_quiet();
  }
};

// SRAM bit flips in the data buffer and snoop filter under random traffic
struct SramFlipsTest : StepTest {
  uint64_t cycles = 200000;
  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }
  uint32_t regs[8] = {};
  uint64_t sf_double_rows = 0;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    for (int i = 0; i < 40; i++) cfg.footprint.push_back(region_line(cfg, 700 + 53 * i));
    cfg.num_rnf = 32;
    traffic_rnf = 8;
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    cfg.allow_irq = true;
    cfg.flip1_in = 1000;
    cfg.flip2_in = 20000;
    cfg.progress_every = 20000;
  }

  void build(Env& env) override {
    for (auto& a : env.slct) a->flips_on = false;
    for (auto& a : env.slcd) a->flips_on = false;
    env.sfp->flips_on = false;
    env.slcp->flips_on = false;
    for (int b = 0; b < TAG_BANKS; b++) {
      SramArray& a = *env.sf[b];
      for (int w = 0; w < WAYS; w++) a.words.push_back({w * SF_WAY_W, SF_WAY_W});
      a.on_flip = [this, &env, b](int row, int bits) {
        if (bits != 2) return;
        env.sf_exempt_sets.insert((uint64_t)row * TAG_BANKS + b);
        sf_double_rows++;
        note("double flip in an SF read of set %d", row * TAG_BANKS + b);
      };
    }
    for (int b = 0; b < 2; b++) {
      SramArray& a = *env.db[b];
      for (int g = 0; g < 4; g++) a.words.push_back({g * 72, 72});
      a.words.push_back({4 * 72, DB_ROW_W - 4 * 72});
    }

    prologue(cycles);
    act("reading the counters and records", [this](Env& e) {
      e.cfg.flip1_in = 0;
      e.cfg.flip2_in = 0;
      e.apb.push_read(EHN_CE_COUNT(EHN_CE_SF), &regs[0]);
      e.apb.push_read(EHN_CE_COUNT(EHN_CE_DB), &regs[1]);
      e.apb.push_read(EHN_ERR_STATUS(EHN_ERR_SRC_SF), &regs[2]);
      e.apb.push_read(EHN_ERR_STATUS(EHN_ERR_SRC_DB), &regs[3]);
      e.apb.push_read(EHN_CE_COUNT(EHN_CE_SLC_TAG), &regs[4]);
      e.apb.push_read(EHN_CE_COUNT(EHN_CE_PLRU), &regs[5]);
    });
    wait_apb();
    act("", [this](Env& e) { check_counts(e); });
    epilogue();
  }

  void check_counts(Env& env) {
    uint64_t sf1 = 0, sf2 = 0, db1 = 0, db2 = 0, sf_reads = 0, db_reads = 0;
    for (auto& a : env.sf) {
      sf1 += a->flips1;
      sf2 += a->flips2;
      sf_reads += a->reads;
    }
    for (auto& a : env.db) {
      db1 += a->flips1;
      db2 += a->flips2;
      db_reads += a->reads;
    }
    uint32_t ce_sf = regs[0] & EHN_CE_COUNT_MASK, ce_db = regs[1] & EHN_CE_COUNT_MASK;
    auto logged = [](uint32_t status) -> uint64_t {
      if (!(status & EHN_ERR_STATUS_VALID)) return 0;
      return 1 + (status >> EHN_ERR_STATUS_OVF_SHIFT & EHN_ERR_STATUS_OVF_MASK);
    };
    uint64_t sf_logged = logged(regs[2]), db_logged = logged(regs[3]);
    note("SF: %llu reads, %llu single flips, %llu corrected; %llu double flips, %llu logged (%llu sets exempt)",
         (unsigned long long)sf_reads, (unsigned long long)sf1, (unsigned long long)ce_sf,
         (unsigned long long)sf_double_rows, (unsigned long long)sf_logged,
         (unsigned long long)env.sf_exempt_sets.size());
    note("data buffer: %llu reads, %llu single flips, %llu corrected; %llu double flips, %llu logged",
         (unsigned long long)db_reads, (unsigned long long)db1, (unsigned long long)ce_db, (unsigned long long)db2,
         (unsigned long long)db_logged);

    if (sf1 == 0 || db1 == 0) fail("the models injected too few single flips (SF %llu, data buffer %llu)",
                                   (unsigned long long)sf1, (unsigned long long)db1);
    if (ce_sf == 0 || ce_sf > sf1)
      fail("SF corrected-error count %u, %llu single flips injected", ce_sf, (unsigned long long)sf1);
    if (ce_db == 0 || ce_db > db1)
      fail("data-buffer corrected-error count %u, %llu single flips injected", ce_db, (unsigned long long)db1);
    if (sf2 && (sf_logged == 0 || (sf_logged > sf2 && sf_logged < 256)))
      fail("SF record logs %llu errors, %llu double flips injected", (unsigned long long)sf_logged,
           (unsigned long long)sf2);
    if (db2 && (db_logged == 0 || (db_logged > db2 && db_logged < 256)))
      fail("data-buffer record logs %llu errors, %llu double flips injected", (unsigned long long)db_logged,
           (unsigned long long)db2);
    if (!sf2 && sf_logged) fail("SF record set with no double flip injected");
    if (!db2 && db_logged) fail("data-buffer record set with no double flip injected");
    if (regs[4] || regs[5]) fail("SLC tag or pLRU counters count %u and %u with their flips off", regs[4], regs[5]);

    // Clear the records that the flips may have filled, memory included for poison read back
    for (uint32_t s : {EHN_ERR_SRC_SF, EHN_ERR_SRC_DB, EHN_ERR_SRC_MEM})
      env.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
  }

  // Degraded sets are cleared only once no cache holds a line
  void after_flush(Env& env) override { env.apb.push_write(EHN_DEGRADE_CLEAR, EHN_DEGRADE_CLEAR_GO); }
};

// Error mode: a double-bit error in beat 1 alone returns the whole line zeroed and poisoned
struct ErrorModeTest : StepTest {
  int armed = -1;  // granule of data-buffer bank 1 to corrupt on every write
  uint64_t corrupted = 0;
  bool error_mode = false;
  int checked = 0;
  uint64_t lines[8] = {};

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.num_rnf = 4;
    cfg.accept_data_errors = true;
    cfg.allow_irq = true;
    for (int k = 0; k < 8; k++) lines[k] = spare_line(cfg, k);
  }

  void read_checked(Env&, Requester& r, const Txn& t) override {
    int k = -1;
    for (int i = 0; i < 8; i++)
      if (lines[i] == t.line) k = i;
    if (k < 0) return;
    int g = k % 4;
    checked++;
    note("RN %u %s line %llx: RespErr %d/%d poison %02x", r.node_id, req_op_name(t.op), (unsigned long long)t.line,
         t.rerr_beat[0], t.rerr_beat[1], t.rpoison);
    if (t.rerr_beat[0] != ERR_DERR || t.rerr_beat[1] != ERR_DERR)
      fail("line %llx with a double-bit error in beat 1: RespErr %d and %d, expected DERR on both beats",
           (unsigned long long)t.line, t.rerr_beat[0], t.rerr_beat[1]);
    if (error_mode) {
      LineData zero;
      if (t.rpoison != 0xff || t.rdata != zero)
        fail("error mode, line %llx: poison %02x data %s, expected a zeroed line poisoned whole",
             (unsigned long long)t.line, t.rpoison, hex_line(t.rdata).c_str());
    } else if (t.rpoison != 1u << (4 + g)) {
      fail("poison mode, line %llx: poison %02x, expected %02x", (unsigned long long)t.line, t.rpoison,
           1u << (4 + g));
    }
  }

  void round(Requester* r, int op, int k) {
    act("", [this, r, op, k](Env&) {
      armed = k % 4;
      corrupted = 0;
      if (r->issue(op, lines[k], op != REQ_READ_ONCE, 0) < 0) fail("%s not issued", req_op_name(op));
    });
    wait_quiet();
    act("", [this, r, k](Env& e) {
      armed = -1;
      if (!corrupted) fail("no data-buffer write of beat 1 to corrupt for line %llx", (unsigned long long)lines[k]);
      if (r->state_of(lines[k]) != LS_I) r->issue(REQ_EVICT, lines[k], false, 0);
      expect_record(e, EHN_ERR_SRC_DB, EHN_ERR_SEV_UNCORR, false, 0, 0, 0);
    });
    wait_quiet();
  }

  void build(Env& env) override {
    env.db[1]->on_write = [this](int, Bits& row) {
      if (armed < 0) return;
      row.flip(armed * 72 + 3);
      row.flip(armed * 72 + 41);
      corrupted++;
    };
    Requester* i0 = env.rni[0].get();
    Requester* f0 = env.rnf[0].get();

    prologue(3000);
    act("poison mode: double-bit error in beat 1", [](Env&) {});
    round(i0, REQ_READ_ONCE, 0);
    round(f0, REQ_READ_SHARED, 1);

    act("error mode", [](Env&) {});
    set_ctrl(EHN_CTRL_POISON_MODE_ERR);
    act("", [this](Env&) { error_mode = true; });
    round(i0, REQ_READ_ONCE, 4);
    round(f0, REQ_READ_SHARED, 5);
    round(i0, REQ_READ_NO_SNP, 6);
    round(f0, REQ_READ_UNIQUE, 7);
    act("", [this](Env&) {
      if (checked != 6) fail("%d of 6 directed reads were checked", checked);
    });

    act("error mode kept, random traffic", [this](Env& e) { traffic(e, true); });
    wait_cycles(4000);
    epilogue();
  }
};

// Watchdog expiry of each request kind, the absorbing entries, the drain and the absorb clear
struct WatchdogTest : WatchdogStepTest {
  uint64_t read_line = 0, write_line = 0, late_line = 0, dataless_line = 0;
  bool hold_read = true, read_seen = false;
  int late_txn = -1;
  uint64_t issued_at = 0, done_before = 0;

  // Model every RN-F, because a request to a contained line snoops all of them
  void configure(Config& cfg) override {
    WatchdogStepTest::configure(cfg);
    cfg.num_rnf = NUM_RNF;
    read_line = spare_line(cfg, 0);
    write_line = spare_line(cfg, 1);
    late_line = spare_line(cfg, 2);
    dataless_line = spare_line(cfg, 3);
  }

  bool swallowed(const SnpFlit& f) {
    uint64_t line = f.addr >> 3;
    return line == write_line || line == dataless_line;
  }

  // Wait for the interrupt of one expiry, check the record's address and clear it. An expiry with a snoop
  // unanswered, or of a write already sent CompDBIDResp, also contains the line.
  void expiry(const std::string& what, uint64_t* line, bool contained = false) {
    wait_for(what + ": error interrupt", [](Env& e) { return e.irq(); }, 4 * 256 * limit);
    act(what + ": interrupt raised", [this, line, contained](Env& e) {
      if (contained) e.refm->contain(*line);
      expect_watchdog_record(e, *line, issued_at, "request");
    });
    wait_apb();
  }

  // Requests that must complete within a few hundred cycles
  void quick(Requester* r, int op, uint64_t line, bool ack, bool error) {
    int id = r->issue(op, line, ack, 0, error);
    if (id < 0) fail("RN %u: %s to line %llx not issued", r->node_id, req_op_name(op), (unsigned long long)line);
  }

  void wait_done(const std::string& what, std::vector<std::pair<Requester*, uint64_t>> pending, uint64_t bound) {
    wait_for(what, [pending](Env&) {
      for (auto& p : pending)
        if (p.first->busy(p.second)) return false;
      return true;
    }, bound);
  }

  void build(Env& env) override {
    Requester* holder = env.rnf[3].get();
    Requester* directed = env.rnf[4].get();
    Requester* io0 = env.rni[0].get();
    Requester* io1 = env.rni[1].get();

    env.mem->read_gate = [this](uint64_t line, uint32_t) {
      if (line != read_line) return true;
      read_seen = true;
      return !hold_read;
    };
    // The slice drops the data of both expired writes, so the reference model must not take it
    io0->wdata_delay = [this, io0](const Txn& t) {
      if (t.line != late_line) return -1;
      io0->mark_dropped(t.id);
      return (int)(256 * limit + 1500);
    };
    directed->wdata_delay = [this, directed](const Txn& t) {
      if (t.line == write_line) directed->mark_dropped(t.id);
      return -1;
    };
    io0->rsp_take = [this, io0](const RspFlit& f) {
      const Txn* t = io0->txn((int)f.txn_id);
      if ((int)f.txn_id == late_txn && t && t->line == late_line && f.opcode != RSP_COMP_DBID_RESP)
        fail("expired write: %s after its CompDBIDResp", rsp_op_name(f.opcode));
      return false;
    };

    prologue(0);
    act("the holder takes two lines", [this, holder](Env&) {
      quick(holder, REQ_READ_SHARED, write_line, true, false);
      quick(holder, REQ_READ_SHARED, dataless_line, true, false);
    });
    wait_done("the holder's reads", {{holder, write_line}, {holder, dataless_line}}, 2000);
    act("traffic starts", [this, holder](Env& e) {
      holder->snoop_override = [this](const SnpFlit& f) { return swallowed(f); };
      traffic(e, true);
    });
    wait_cycles(2000);

    // Read held at memory, with a read and a write chained behind it
    act("read: ReadOnce held at memory", [this, io1](Env& e) {
      done_before = completed(e);
      issued_at = e.now;
      quick(io1, REQ_READ_ONCE, read_line, false, true);
    });
    wait_for("the held read at memory", [this](Env&) { return read_seen; });
    wait_cycles(200);
    act("read: ReadShared and WriteUniqueFull chained behind it", [this, directed, io0](Env&) {
      quick(directed, REQ_READ_SHARED, read_line, true, true);
      quick(io0, REQ_WRITE_UNIQUE_FULL, read_line, false, true);
    });
    expiry("read", &read_line);
    wait_done("read: CompData NDERR to both reads, CompDBIDResp NDERR to the chained write",
              {{io1, read_line}, {directed, read_line}, {io0, read_line}}, 400);
    act("read: memory answers the absorbing entry late", [this](Env&) { hold_read = false; });

    // A WriteUnique has its CompDBIDResp before its snoops complete, so it never expires without a DBID
    act("write: WriteUniqueFull with its SnpMakeInvalid lost", [this, directed](Env& e) {
      issued_at = e.now;
      quick(directed, REQ_WRITE_UNIQUE_FULL, write_line, false, false);
    });
    expiry("write with its snoop lost", &write_line, true);
    wait_cycles(400);
    act("write: no completion after the CompDBIDResp", [this, directed](Env&) {
      if (directed->busy(write_line)) fail("the write with its snoop lost is still outstanding");
    });

    // Write whose data comes after expiry
    act("write: WriteUniqueFull whose data comes after expiry", [this, io0](Env& e) {
      issued_at = e.now;
      late_txn = io0->issue(REQ_WRITE_UNIQUE_FULL, late_line, false, 0);
      if (late_txn < 0) fail("WriteUniqueFull not issued");
    });
    expiry("write waiting for data", &late_line, true);
    wait_for("write: late data sent and dropped", [this, io0](Env&) { return !io0->busy(late_line); },
             4 * 256 * limit);

    // Dataless request whose snoop is never answered
    act("dataless: MakeInvalid with its SnpMakeInvalid lost", [this, directed](Env& e) {
      issued_at = e.now;
      quick(directed, REQ_MAKE_INVALID, dataless_line, false, true);
    });
    expiry("dataless", &dataless_line, true);
    wait_done("dataless: Comp I NDERR", {{directed, dataless_line}}, 400);

    // New requests to the absorbed lines
    act("new requests to the four absorbed lines", [this, directed, io1](Env&) {
      quick(directed, REQ_READ_UNIQUE, read_line, true, true);
      quick(directed, REQ_CLEAN_SHARED, write_line, false, true);
      quick(directed, REQ_WRITE_UNIQUE_PTL, late_line, false, true);
      quick(io1, REQ_READ_ONCE, dataless_line, false, true);
    });
    wait_done("the new requests complete with NDERR",
              {{directed, read_line}, {directed, write_line}, {directed, late_line}, {io1, dataless_line}}, 400);
    wait_cycles(2000);
    act("other lines served; late data dropped and nothing further logged", [this](Env& e) {
      uint64_t n = completed(e) - done_before;
      note("%llu requests completed since the first held request", (unsigned long long)n);
      if (n < 100) fail("only %llu requests completed around the expired entries", (unsigned long long)n);
      check_error_records(e, 0);
    });
    wait_apb();

    // Drain with four absorbing entries
    act("traffic stops", [this](Env& e) { traffic(e, false); });
    wait_for("requesters idle", [](Env& e) { return e.quiesced(); }, 20000);
    drain_within("draining with four absorbing entries", 5000, true);
    act("drain request cleared; absorb clear", [](Env& e) {
      program_drain(e, false);
      e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_TRACKER);
    });
    wait_apb();

    // Lines served normally after the clear
    act("absorbing entries cleared; the four lines read again", [this, holder, directed, io0, io1](Env&) {
      holder->snoop_override = nullptr;

      // Answer with data for one contained line and without for the other, so that one read is a fenced miss
      holder->snoop_pick = [this](const SnpFlit& f, const std::vector<SnpAnswer>& answers) {
        uint64_t line = f.addr >> 3;
        for (size_t i = 0; i < answers.size(); i++)
          if ((line == write_line && answers[i].data) || (line == dataless_line && !answers[i].data)) return (int)i;
        return -1;
      };
      quick(directed, REQ_READ_SHARED, read_line, true, false);
      quick(io0, REQ_READ_ONCE, write_line, false, false);
      quick(io1, REQ_READ_ONCE, late_line, false, false);
      quick(directed, REQ_READ_UNIQUE, dataless_line, true, false);
    });
    wait_done("reads after the clear",
              {{directed, read_line}, {io0, write_line}, {io1, late_line}, {directed, dataless_line}}, 4000);
    act("the three contained lines broadcast, and reads without a cached copy get the fenced DERR", [](Env& e) {
      note("%llu reads of contained lines checked, %llu of them fenced misses",
           (unsigned long long)e.refm->contained_reads, (unsigned long long)e.refm->fenced_misses);
      if (e.refm->contained_reads != 3 || e.refm->fenced_misses != 2)
        fail("%llu reads of contained lines checked, %llu fenced misses, expected 3 and 2",
             (unsigned long long)e.refm->contained_reads, (unsigned long long)e.refm->fenced_misses);
      e.rnf[3]->snoop_pick = nullptr;
    });
    act("traffic again", [this](Env& e) { traffic(e, true); });
    wait_cycles(3000);
    epilogue();
  }
};

// Drain handshake under traffic, and mode writes in and out of the drained state
struct DrainTest : StepTest {
  uint64_t held_line = 0;
  bool hold = false, held_seen = false;
  uint64_t done_at_drain = 0, out_at_drain[CH_COUNT] = {};
  uint32_t status = 0;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.num_rnf = 6;
    cfg.max_outstanding = 4;
    held_line = spare_line(cfg, 0);
  }

  void build(Env& env) override {
    env.mem->read_gate = [this](uint64_t line, uint32_t) {
      if (line != held_line) return true;
      held_seen = true;
      return !hold;
    };
    const uint32_t wdog = env.cfg.wdog_limit & EHN_WDOG_LIMIT_MASK;
    prologue(0);
    act("traffic starts", [this](Env& e) { traffic(e, true); });
    wait_cycles(4000);

    // Refuse mode writes outside the drained state
    act("mode writes outside the drained state", [this, wdog](Env& e) {
      if (e.retry_acks) fail("%llu RetryAcks: the tracker filled, so credits may be owed", (unsigned long long)e.retry_acks);
      hold = true;
      e.rni[1]->issue(REQ_READ_ONCE, held_line, false, 0);
      e.apb.push_write(EHN_WDOG_LIMIT, 0x123, true);
      e.apb.push_check(EHN_WDOG_LIMIT, ~0u, wdog);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | EHN_CTRL_POISON_MODE_ERR, true);
      e.apb.push_check(EHN_CTRL, ~0u, 0);
    });
    wait_for("the held read at memory", [this](Env&) { return held_seen; });
    act("drain requested while a read is held", [wdog](Env& e) {
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
      e.apb.push_write(EHN_WDOG_LIMIT, 0x123, true);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_DRAINED, 0);
      e.apb.push_check(EHN_WDOG_LIMIT, ~0u, wdog);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ);
    });
    wait_apb();
    act("", [this](Env& e) {
      hold = false;
      e.apb.push_poll(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_IDLE_MASK << EHN_STATUS_IDLE_SHIFT,
                       EHN_STATUS_IDLE_MASK << EHN_STATUS_IDLE_SHIFT);
    });
    wait_apb();

    // Hold every request while drained
    act("drained; requests must wait", [this](Env& e) {
      done_at_drain = completed(e);
      for (int ch = 0; ch < CH_COUNT; ch++) out_at_drain[ch] = e.out_flits(ch);
    });
    wait_cycles(3000);
    act("", [this](Env& e) {
      uint64_t waiting = 0;
      for (auto& r : e.rnf) waiting += r->outstanding();
      for (auto& r : e.rni) waiting += r->outstanding();
      note("%llu requests waiting, %zu REQ flits queued at the link", (unsigned long long)waiting,
           e.in_queued(CH_REQ));
      if (waiting == 0) fail("no request was waiting during the drain");
      if (completed(e) != done_at_drain) fail("%llu requests completed while drained",
                                              (unsigned long long)(completed(e) - done_at_drain));
      for (int ch = 0; ch < CH_COUNT; ch++)
        if (e.out_flits(ch) != out_at_drain[ch])
          fail("%llu %s flits left the slice while drained", (unsigned long long)(e.out_flits(ch) - out_at_drain[ch]),
               chan_name(ch));
    });

    // Take mode writes while drained
    act("mode writes while drained", [wdog](Env& e) {
      e.apb.push_write(EHN_WDOG_LIMIT, 0x123);
      e.apb.push_check(EHN_WDOG_LIMIT, ~0u, 0x123);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | EHN_CTRL_POISON_MODE_ERR);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ | EHN_CTRL_POISON_MODE_ERR);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
      e.apb.push_write(EHN_WDOG_LIMIT, wdog);
      e.apb.push_check(EHN_WDOG_LIMIT, ~0u, wdog);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
      e.apb.push_write(EHN_CTRL, 0);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_DRAINED, 0);
    });
    wait_apb();
    act("drain released", [this](Env& e) { done_at_drain = completed(e); });
    wait_cycles(3000);
    act("", [this](Env& e) {
      uint64_t n = completed(e) - done_at_drain;
      note("%llu requests completed after the drain was released", (unsigned long long)n);
      if (n < 50) fail("traffic did not resume after the drain (%llu completions)", (unsigned long long)n);
    });
    epilogue();
  }
};

// Floors 32, 32, 0, 0: RN-F 15 alone in class 1, every other requester in class 0, and
// memory answers reads of the two classes in turn so that their entries retire alternately
struct CreditFloorsTest : StepTest {
  uint64_t cycles = 30000;
  int next_class = 0;
  uint64_t last_release = 0, class_wait_since = 0;
  uint64_t released[2] = {0, 0};
  const uint64_t pace = 24;

  void configure(Config& cfg) override {
    cfg.rnf_weights = {{REQ_READ_ONCE, 1}, {REQ_READ_NO_SNP, 1}};
    cfg.rni_weights = {{REQ_READ_ONCE, 1}, {REQ_READ_NO_SNP, 1}};
    cfg.num_rnf = 32;
    cfg.num_rni = 16;
    cfg.max_outstanding = 4;
    cfg.issue_prob = 0.5;
    cfg.hold_while_retried = true;
    cfg.mem_lat_min = 40;
    cfg.mem_lat_max = 60;
    cfg.floors[0] = 32;
    cfg.floors[1] = 32;
    cfg.class_of_rn.assign(48, 0);
    cfg.class_of_rn[15] = 1;
    for (int i = 0; i < 3000; i++) cfg.footprint.push_back(region_line(cfg, 1000 + 17 * i));
  }

  int class_of_line(Env& env, uint64_t line) {
    for (auto& r : env.rnf)
      if (r->busy(line)) return r->qos_class;
    for (auto& r : env.rni)
      if (r->busy(line)) return r->qos_class;
    return 0;
  }

  void build(Env& env) override {
    env.rnf[15]->max_outstanding = 48;
    env.mem->read_gate = [this, &env](uint64_t line, uint32_t) {
      if (env.now - last_release < pace) return false;
      int c = class_of_line(env, line) ? 1 : 0;
      if (class_wait_since == 0) class_wait_since = env.now;
      // Take the other class when the wanted one has had nothing ready for a while
      if (c != next_class && env.now - class_wait_since < 4 * pace) return false;
      last_release = env.now;
      class_wait_since = 0;
      released[c]++;
      next_class = 1 - c;
      return true;
    };
    prologue(0);
    act("traffic starts", [this](Env& e) {
      traffic(e, true);
      e.cfg.grant_check_from = e.now + 4000;
    });
    wait_cycles(cycles);
    epilogue();
  }

  void report(Env& env) override {
    uint64_t worst0 = 0;
    int worst_rn = -1;
    for (auto& r : env.rnf)
      if (r->index != 15 && r->max_grant_wait > worst0) {
        worst0 = r->max_grant_wait;
        worst_rn = r->index;
      }
    for (auto& r : env.rni)
      if (r->max_grant_wait > worst0) {
        worst0 = r->max_grant_wait;
        worst_rn = 32 + r->index;
      }
    note("memory released %llu class-0 and %llu class-1 reads; RetryAck %llu, PCrdGrant %llu",
         (unsigned long long)released[0], (unsigned long long)released[1], (unsigned long long)env.retry_acks,
         (unsigned long long)env.grants_total);
    note("longest wait: class 0 %llu grants (requester index %d), class 1 (RN-F 15) %llu grants, bound %d",
         (unsigned long long)worst0, worst_rn, (unsigned long long)env.rnf[15]->max_grant_wait, env.cfg.grant_bound);
    if (env.retry_acks < 100) fail("only %llu RetryAcks: the tracker was not held full", (unsigned long long)env.retry_acks);
    if (released[1] < 100) fail("only %llu class-1 reads released", (unsigned long long)released[1]);
    uint64_t worst = std::max(worst0, env.rnf[15]->max_grant_wait);
    if (worst > (uint64_t)env.cfg.grant_bound)
      fail("a retried request waited %llu grants for its credit (bound %d)", (unsigned long long)worst,
           env.cfg.grant_bound);
  }
};

// Requests to a line whose SF entry was lost in a degraded set must snoop every other RN-F
struct SfDegradeTest : StepTest {
  std::vector<int> ops = {REQ_CLEAN_INVALID, REQ_MAKE_INVALID,       REQ_CLEAN_SHARED,          REQ_READ_ONCE,
                          REQ_READ_SHARED,   REQ_READ_CLEAN,         REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE,
                          REQ_MAKE_UNIQUE,   REQ_WRITE_UNIQUE_FULL,  REQ_WRITE_UNIQUE_PTL,      REQ_READ_NO_SNP};
  std::vector<uint64_t> snoops_before;
  int failed_ops = 0;
  std::string failed_names;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.num_rnf = 32;
    traffic_rnf = 8;
    cfg.allow_irq = true;
  }

  int set_of(int round) { return 40 + 16 * round; }
  uint64_t line_x(const Config& cfg, int round) { return region_line(cfg, set_of(round) + (uint64_t)cfg.sf_sets); }
  uint64_t line_y(const Config& cfg, int round) { return region_line(cfg, set_of(round) + 2 * (uint64_t)cfg.sf_sets); }

  // Way of the SF row that holds the line, or -1
  static int sf_way(Env& env, uint64_t line) {
    int set_w = __builtin_ctz(env.cfg.sf_sets);
    uint64_t set = line & (env.cfg.sf_sets - 1);
    const Bits& row = env.sf[set & 3]->peek((int)(set >> 2));
    for (int w = 0; w < WAYS; w++) {
      int lo = w * SF_WAY_W;
      if (row.get(lo + 37 + SF_TAG_W, 2) != SF_INVALID && row.get(lo + 37, SF_TAG_W) == line >> set_w) return w;
    }
    return -1;
  }

  void round(Env& env, int k) {
    int op = ops[k];
    Requester* owner = env.rnf[3].get();
    Requester* req = env.rnf[0].get();
    Requester* other = env.rni[0].get();
    uint64_t x = line_x(env.cfg, k), y = line_y(env.cfg, k);

    // Make RN-F 3 hold X dirty
    act(std::string("degraded set, ") + req_op_name(op), [owner, x](Env&) { owner->issue(REQ_READ_UNIQUE, x, true, 0); });
    wait_quiet();
    act("", [owner, x](Env&) {
      if (!is_unique(owner->state_of(x))) {
        fail("RN-F 3 did not get line %llx unique", (unsigned long long)x);
        return;
      }
      owner->store(x, true);
    });

    // Upset two bits of X's SF entry and let a read of Y in the same set find them
    act("", [this, other, x, y](Env& e) {
      int w = sf_way(e, x);
      if (w < 0) {
        fail("no SF way holds line %llx", (unsigned long long)x);
        return;
      }
      uint64_t set = x & (e.cfg.sf_sets - 1);
      e.sf_exempt_sets.insert(set);
      e.sf[set & 3]->upset((int)(set >> 2), w * SF_WAY_W + 8);
      e.sf[set & 3]->upset((int)(set >> 2), w * SF_WAY_W + 21);
      other->issue(REQ_READ_ONCE, y, false, 0);
    });
    wait_quiet();
    act("", [](Env& e) { expect_record(e, EHN_ERR_SRC_SF, EHN_ERR_SEV_UNCORR, false, 0, 0, 0); });
    wait_apb();

    // Check that the request snoops every RN-F but its own
    act("", [this, req, op, x](Env& e) {
      snoops_before.clear();
      for (auto& r : e.rnf) snoops_before.push_back(r->snoops);
      int id = req->issue(op, x, op != REQ_CLEAN_INVALID && op != REQ_MAKE_INVALID && op != REQ_CLEAN_SHARED, 0);
      if (id < 0) fail("%s not issued", req_op_name(op));
    });
    wait_quiet();
    act("", [this, req, owner, op, x](Env& e) {
      std::string missed;
      for (auto& r : e.rnf)
        if (r->index != req->index && r->snoops == snoops_before[r->index]) missed += " " + std::to_string(r->index);
      bool invalidating = op != REQ_CLEAN_SHARED && op != REQ_READ_ONCE && op != REQ_READ_NO_SNP &&
                          op != REQ_READ_SHARED && op != REQ_READ_CLEAN && op != REQ_READ_NOT_SHARED_DIRTY;
      if (!missed.empty() || (invalidating && owner->state_of(x) != LS_I)) {
        note("%s of line %llx in a degraded set: RN-F 3 left in %s, not snooped:%s", req_op_name(op),
             (unsigned long long)x, state_name(owner->state_of(x)), missed.c_str());
        failed_ops++;
        failed_names += std::string(" ") + req_op_name(op);
      }
      for (Requester* r : {owner, req}) {
        LineState st = r->state_of(x);
        if (st == LS_UD || st == LS_SD) {
          r->issue(REQ_WRITE_BACK_FULL, x, false, 0);
        } else if (st != LS_I) {
          r->issue(REQ_EVICT, x, false, 0);
        }
      }
    });
    wait_quiet();
  }

  void build(Env& env) override {
    prologue(2000);
    for (int k = 0; k < (int)ops.size(); k++) round(env, k);
    act("", [this](Env&) {
      if (failed_ops) fail("%d of %zu requests in a degraded set missed a snoop:%s", failed_ops, ops.size(),
                           failed_names.c_str());
    });
    epilogue();
  }

  void after_flush(Env& env) override { env.apb.push_write(EHN_DEGRADE_CLEAR, EHN_DEGRADE_CLEAR_GO); }
};

// Register map: reset values, field masks, refusal outside the drained state, byte strobes,
// unused addresses, the slice-hash check and the interrupt enables
struct RegsTest : StepTest {
  struct Reg {
    uint32_t addr;
    uint32_t mask;
    uint32_t reset;
  };
  std::vector<Reg> modes;
  uint64_t misrouted = 0, routed = 0;
  int misrouted_txn = -1;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.allow_irq = true;
    for (uint64_t k = 0; k < 64 && (!misrouted || !routed); k++) {
      uint64_t line = spare_line(cfg, (int)k);
      if (slice_hash(line << 6) != cfg.slice_idx) {
        if (!misrouted) misrouted = line;
      } else if (!routed) {
        routed = line;
      }
    }
  }

  // Slice hash of the package: the line address folded to 4 bits by XOR
  static uint32_t slice_hash(uint64_t addr) {
    uint32_t h = 0;
    for (int i = 6; i < ADDR_W; i += 4) h ^= (uint32_t)(addr >> i) & 0xf;
    return h;
  }

  static uint32_t region_ctrl(uint32_t value) {
    uint32_t size = value & EHN_REGION_CTRL_SIZE_MASK;
    if (size < EHN_REGION_CTRL_SIZE_MIN) size = EHN_REGION_CTRL_SIZE_MIN;
    if (size > EHN_REGION_CTRL_SIZE_MAX) size = EHN_REGION_CTRL_SIZE_MAX;
    return (value & 0x80007f00u) | size;
  }

  // Value the register reads back after a write of value
  static uint32_t kept(const Reg& r, uint32_t value) {
    for (uint32_t n = 0; n < EHN_REGIONS; n++)
      if (r.addr == EHN_REGION_CTRL(n)) return region_ctrl(value);
    return value & r.mask;
  }

  // Pattern that writes no reserved value (GROUP_POLICY fields must not be 3)
  static uint32_t pattern(const Reg& r, int k) {
    if (r.addr == EHN_GROUP_POLICY) return k ? 0x66 : 0x99;
    return k ? 0x5a5a5a5au : 0xffffffffu;
  }

  // Value that register programming leaves
  uint32_t programmed(const Env& e, const Reg& r) {
    const Config& c = e.cfg;
    if (r.addr == EHN_RNF_BASE) return c.rnf_base;
    if (r.addr == EHN_RNI_BASE) return c.rni_base;
    if (r.addr == EHN_WDOG_LIMIT) return c.wdog_limit & EHN_WDOG_LIMIT_MASK;
    if (r.addr == EHN_REGION_BASE_LO(0)) return (uint32_t)c.region_base & EHN_REGION_BASE_LO_MASK;
    if (r.addr == EHN_REGION_BASE_HI(0)) return (uint32_t)(c.region_base >> 32) & EHN_REGION_BASE_HI_MASK;
    if (r.addr == EHN_REGION_CTRL(0))
      return (uint32_t)c.region_log2 | c.mem_nid << EHN_REGION_CTRL_NID_SHIFT | EHN_REGION_CTRL_VALID;
    return r.reset;
  }

  void build(Env& env) override {
    modes = {{EHN_RNF_BASE, 0x7f, 0},        {EHN_RNI_BASE, 0x7f, 32},          {EHN_HASH_CTRL, 0x1, 0},
             {EHN_DIRECT_CTRL, 0x7, 0},      {EHN_STASH_EN, 0xffffffffu, 0},    {EHN_WDOG_LIMIT, 0xfff, 0xfff},
             {EHN_SCRUB_INTERVAL, 0xffff, 0}, {EHN_CLASS_FLOOR, 0x7f7f7f7fu, 0}, {EHN_GROUP_POLICY, 0xff, 0}};
    for (uint32_t g = 0; g < 4; g++) modes.push_back({EHN_WAY_MASK(g), 0xffff, 0xffff});
    for (uint32_t w = 0; w < 3; w++) modes.push_back({EHN_GROUP_MAP(16 * w), 0xffffffffu, 0});
    for (uint32_t n = 0; n < EHN_REGIONS; n++) {
      modes.push_back({EHN_REGION_BASE_LO(n), EHN_REGION_BASE_LO_MASK, 0});
      modes.push_back({EHN_REGION_BASE_HI(n), EHN_REGION_BASE_HI_MASK, 0});
      modes.push_back({EHN_REGION_CTRL(n), 0x80007f3fu, EHN_REGION_CTRL_SIZE_MIN});
    }

    // Check every reset value
    then("", [](Env& e) { return !e.in_reset(); });
    act("reset values", [this](Env& e) {
      e.apb.push_check(EHN_ID, ~0u, EHN_ID_VALUE);
      e.apb.push_check(EHN_CTRL, ~0u, 0);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_DRAINED, 0);
      e.apb.push_check(EHN_DEGRADE_CLEAR, ~0u, 0);
      for (const Reg& r : modes) e.apb.push_check(r.addr, ~0u, r.reset);
      for (uint32_t s = 0; s < EHN_ERR_SOURCES; s++)
        for (uint32_t a : {EHN_ERR_STATUS(s), EHN_ERR_ADDR_LO(s), EHN_ERR_ADDR_HI(s), EHN_ERR_INFO(s)})
          e.apb.push_check(a, ~0u, 0);
      for (uint32_t c = 0; c < EHN_CE_SOURCES; c++) e.apb.push_check(EHN_CE_COUNT(c), ~0u, 0);
      e.apb.push_check(EHN_IRQ_ENABLE, ~0u, 0);
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, 0);
      e.apb.push_poll(EHN_STATUS, EHN_STATUS_INIT_DONE, EHN_STATUS_INIT_DONE);
    });
    wait_apb();
    prologue(2000);

    // Refuse every mode write outside the drained state
    act("mode writes outside the drained state", [this](Env& e) {
      for (const Reg& r : modes) {
        e.apb.push_write(r.addr, pattern(r, 1), true);
        e.apb.push_check(r.addr, ~0u, programmed(e, r));
      }
      e.apb.push_write(EHN_CTRL, EHN_CTRL_BCAST_ALL, true);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_SCRUB_EN, true);
      e.apb.push_check(EHN_CTRL, ~0u, 0);
    });
    wait_apb();

    // Write two patterns to every mode register while drained, then restore it
    act("mode writes while drained", [this](Env& e) {
      program_drain(e, true);
      for (const Reg& r : modes) {
        for (int k = 0; k < 2; k++) {
          e.apb.push_write(r.addr, pattern(r, k));
          e.apb.push_check(r.addr, ~0u, kept(r, pattern(r, k)));
        }
        e.apb.push_write(r.addr, programmed(e, r));
        e.apb.push_check(r.addr, ~0u, programmed(e, r));
      }
      e.apb.push_write(EHN_REGION_CTRL(3), 5);
      e.apb.push_check(EHN_REGION_CTRL(3), ~0u, EHN_REGION_CTRL_SIZE_MIN);
      e.apb.push_write(EHN_REGION_CTRL(3), EHN_REGION_CTRL_SIZE_MIN);
      uint32_t all = EHN_CTRL_DRAIN_REQ | EHN_CTRL_BCAST_ALL | EHN_CTRL_POISON_MODE_ERR | EHN_CTRL_SCRUB_EN;
      e.apb.push_write(EHN_CTRL, all);
      e.apb.push_check(EHN_CTRL, ~0u, all);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ);

      // Byte strobes: only the enabled bytes change
      uint32_t wdog = e.cfg.wdog_limit & EHN_WDOG_LIMIT_MASK;
      e.apb.push_write_strb(EHN_WDOG_LIMIT, 0xabcdef23u, 0x1);
      e.apb.push_check(EHN_WDOG_LIMIT, ~0u, (wdog & 0xf00) | 0x23);
      e.apb.push_write_strb(EHN_WDOG_LIMIT, 0xabcd0423u, 0x2);
      e.apb.push_check(EHN_WDOG_LIMIT, ~0u, 0x423);
      e.apb.push_write_strb(EHN_STASH_EN, 0x11223344u, 0xa);
      e.apb.push_check(EHN_STASH_EN, ~0u, 0x11003300u);
      e.apb.push_write_strb(EHN_STASH_EN, 0x11223344u, 0x0);
      e.apb.push_check(EHN_STASH_EN, ~0u, 0x11003300u);
      e.apb.push_write(EHN_STASH_EN, 0);
      e.apb.push_write(EHN_WDOG_LIMIT, wdog);
      e.apb.push_check(EHN_WDOG_LIMIT, ~0u, wdog);

      // Region 1 overlaps region 0 with another node, and the lower region wins
      e.apb.push_write(EHN_REGION_BASE_LO(1), (uint32_t)e.cfg.region_base & EHN_REGION_BASE_LO_MASK);
      e.apb.push_write(EHN_REGION_BASE_HI(1), (uint32_t)(e.cfg.region_base >> 32) & EHN_REGION_BASE_HI_MASK);
      e.apb.push_write(EHN_REGION_CTRL(1), (uint32_t)e.cfg.region_log2 |
                                               (e.cfg.mem_nid + 1) << EHN_REGION_CTRL_NID_SHIFT |
                                               EHN_REGION_CTRL_VALID);
    });
    wait_apb();

    // Ignore writes to unused addresses and read-only registers without an error
    act("unused addresses and read-only registers", [](Env& e) {
      for (uint32_t a : {0x02cu, 0x038u, 0x05cu, 0x0fcu, 0x180u, 0x2c0u, 0x314u, 0x388u, 0xffcu}) {
        e.apb.push_write(a, 0xffffffffu);
        e.apb.push_check(a, ~0u, 0);
      }
      for (uint32_t a : {EHN_ID, EHN_IRQ_STATUS, EHN_ERR_ADDR_LO(EHN_ERR_SRC_REQ), EHN_ERR_ADDR_HI(EHN_ERR_SRC_REQ),
                         EHN_ERR_INFO(EHN_ERR_SRC_REQ)})
        e.apb.push_write(a, 0xffffffffu);
      e.apb.push_check(EHN_ID, ~0u, EHN_ID_VALUE);
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, 0);
      e.apb.push_check(EHN_ERR_ADDR_LO(EHN_ERR_SRC_REQ), ~0u, 0);
      e.apb.push_check(EHN_ERR_ADDR_HI(EHN_ERR_SRC_REQ), ~0u, 0);
      e.apb.push_check(EHN_ERR_INFO(EHN_ERR_SRC_REQ), ~0u, 0);
      e.apb.push_write(EHN_HASH_CTRL, EHN_HASH_CTRL_CHECK_EN);
      e.apb.push_write(EHN_CTRL, 0);
    });
    wait_apb();

    // Misrouted request with the slice-hash check on
    act("slice-hash check", [this](Env& e) {
      if (!misrouted || !routed) {
        fail("no spare line hashes to this slice and another");
        return;
      }
      misrouted_txn = e.rni[0]->issue(REQ_READ_ONCE, misrouted, false, 0, true);
      e.rni[1]->issue(REQ_READ_ONCE, routed, false, 0);
    });
    wait_quiet();
    act("", [this](Env& e) {
      check_request_record(e, e.line_addr(misrouted), e.cfg.rni_base, (uint32_t)misrouted_txn, REQ_READ_ONCE,
                           EHN_REQ_CAUSE_MISROUTE);
      program_drain(e, true);
      e.apb.push_write(EHN_HASH_CTRL, 0);
      e.apb.push_write(EHN_CTRL, 0);
    });
    wait_apb();

    // Interrupt enables gate the output, not the pending bits
    act("interrupt enables", [this](Env& e) {
      e.apb.push_write(EHN_IRQ_ENABLE, EHN_IRQ_MASK & ~EHN_IRQ_SRC(EHN_ERR_SRC_REQ));
      e.apb.push_check(EHN_IRQ_ENABLE, ~0u, EHN_IRQ_MASK & ~EHN_IRQ_SRC(EHN_ERR_SRC_REQ));
      uint64_t unmapped = (e.cfg.region_base + (1ull << e.cfg.region_log2)) >> 6;
      e.rni[0]->issue(REQ_READ_ONCE, unmapped, false, 0, true);
    });
    wait_quiet();
    act("", [](Env& e) {
      if (e.irq()) fail("interrupt raised for a source whose enable is off");
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, EHN_IRQ_SRC(EHN_ERR_SRC_REQ));
      e.apb.push_write(EHN_IRQ_ENABLE, EHN_IRQ_MASK);
    });
    wait_apb();
    wait_cycles(4);
    act("", [](Env& e) {
      if (!e.irq()) fail("interrupt low with a pending source enabled");
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_REQ), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, 0);
    });
    wait_apb();
    wait_cycles(4);
    act("", [](Env& e) {
      if (e.irq()) fail("interrupt high after the record was cleared");
    });

    // Count a corrected SF error from a stored upset, then clear the counter by a write
    act("corrected-error counter", [this](Env& e) {
      uint64_t line = e.cfg.footprint[0];
      uint64_t set = line & (e.cfg.sf_sets - 1);
      e.sf[set & 3]->upset((int)(set >> 2), 77);
      e.rni[0]->issue(REQ_READ_ONCE, line, false, 0);
    });
    wait_quiet();
    act("", [](Env& e) {
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_SF), ~0u, 1);
      e.apb.push_write(EHN_CE_COUNT(EHN_CE_SF), 0x1234);
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_SF), ~0u, 0);
    });
    wait_apb();

    // Correct a pLRU upset, then log a double one
    act("pLRU errors", [](Env& e) {
      uint64_t line = spare_line(e.cfg, 40);
      e.sfp->upset((int)(line & (e.cfg.sf_sets - 1)), 3);
      e.rnf[2]->issue(REQ_READ_SHARED, line, true, 0);
    });
    wait_quiet();
    act("", [](Env& e) {
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_PLRU), ~0u, 1);
      e.apb.push_write(EHN_CE_COUNT(EHN_CE_PLRU), 0);
      uint64_t line = spare_line(e.cfg, 41);
      e.sfp->upset((int)(line & (e.cfg.sf_sets - 1)), 2);
      e.sfp->upset((int)(line & (e.cfg.sf_sets - 1)), 9);
      e.rnf[2]->issue(REQ_READ_SHARED, line, true, 0);
    });
    wait_quiet();
    act("", [](Env& e) {
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_PLRU), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_PLRU), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_PLRU), ~0u, 0);
    });
    wait_apb();

    // Log a snoop response that no snoop asked for, and drop it
    act("unexpected snoop response", [](Env& e) {
      RspFlit r;
      r.tgt_id = e.cfg.slice_nid;
      r.src_id = e.cfg.rnf_base + 1;
      r.txn_id = 0x3f;
      r.opcode = RSP_SNP_RESP;
      r.resp = RESP_I;
      e.send(CH_RSP, r.pack());
    });
    wait_quiet();
    act("", [](Env& e) {
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID);
    });
    wait_apb();

    act("random traffic with overlapping regions", [this](Env& e) { traffic(e, true); });
    wait_cycles(4000);
    epilogue();
  }
};

TestRegistration reg_mem("mem-errors", maker<MemErrorsTest>());
TestRegistration reg_link("link-parity", maker<LinkParityTest>());
TestRegistration reg_sram("sram-flips", maker<SramFlipsTest>());
TestRegistration reg_mode("error-mode", maker<ErrorModeTest>());
TestRegistration reg_wdog("watchdog", maker<WatchdogTest>());
TestRegistration reg_drain("drain", maker<DrainTest>());
TestRegistration reg_floors("credit-fairness-floors", maker<CreditFloorsTest>());
TestRegistration reg_degrade("sf-degrade", maker<SfDegradeTest>());
TestRegistration reg_regs("registers", maker<RegsTest>());

}  // namespace

}  // namespace ehn
