// Containment of unsent snoops and of expiries in one tick

#include <algorithm>
#include <memory>

#include "ehn_tb_contain.h"

namespace ehn {

namespace {

constexpr uint64_t UNIT = CONTAIN_UNIT;

// The completion that an expiry sends may leave a few cycles either side of the interrupt
constexpr uint64_t COMPLETION_SLACK = 8;

// WDOG INFO fields
constexpr uint32_t INFO_SNOOP_AWAITED = 1u << 16;

struct RecordCase : ContainCase {
  uint32_t wdog[4] = {};
  uint32_t proto_status = 0;
  uint64_t irq_at = 0;
  bool count_writes = false;
  std::map<uint64_t, int> memory_writes;

  void start(Env& env) override {
    env.mem->on_write = [this](uint64_t line, bool) {
      if (count_writes) memory_writes[line]++;
    };
    ContainCase::start(env);
  }

  // Wait for the interrupt, then check the watchdog record
  void expect_record(const std::vector<std::pair<uint64_t, int>>& expiries, uint32_t overflow, const char* what) {
    wait_for(std::string("the watchdog interrupt after ") + what, [](Env& e) { return e.irq(); },
             4 * UNIT * limit);
    act("", [this](Env& e) {
      irq_at = e.now;
      note("watchdog interrupt %llu cycles after the request", (unsigned long long)(e.now - armed_at));
    });
    read_record(expiries, overflow);
  }

  // Check the watchdog record against the expired lines and their opcodes, and clear it
  void read_record(const std::vector<std::pair<uint64_t, int>>& expiries, uint32_t overflow) {
    act("", [this](Env& e) {
      uint32_t s = EHN_ERR_SRC_WDOG;
      e.apb.push_read(EHN_ERR_STATUS(s), &wdog[0]);
      e.apb.push_read(EHN_ERR_ADDR_LO(s), &wdog[1]);
      e.apb.push_read(EHN_ERR_ADDR_HI(s), &wdog[2]);
      e.apb.push_read(EHN_ERR_INFO(s), &wdog[3]);
      e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_SRC(s), EHN_IRQ_SRC(s));
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    act("", [this, expiries, overflow](Env& e) {
      uint64_t addr = wdog[1] | (uint64_t)(wdog[2] & EHN_ERR_ADDR_HI_MASK) << 32;
      uint32_t sev = wdog[0] >> EHN_ERR_STATUS_SEV_SHIFT & EHN_ERR_STATUS_SEV_MASK;
      uint32_t count = wdog[0] >> EHN_ERR_STATUS_OVF_SHIFT & EHN_ERR_STATUS_OVF_MASK;
      uint32_t op = wdog[3] >> 6 & 0x3f;
      note("watchdog record: status %08x, address %llx, INFO %08x (opcode %02x, snoop responses awaited %u)",
           wdog[0], (unsigned long long)addr, wdog[3], op, wdog[3] & INFO_SNOOP_AWAITED ? 1 : 0);
      if (!(wdog[0] & EHN_ERR_STATUS_VALID) || sev != EHN_ERR_SEV_UNCORR)
        defer("watchdog record status %08x, expected valid and uncorrected", wdog[0]);
      int opcode = -1;
      for (auto& expiry : expiries)
        if (addr == e.line_addr(expiry.first)) opcode = expiry.second;
      if (opcode < 0)
        defer("watchdog record address %llx names none of the expired lines", (unsigned long long)addr);
      else if (op != (uint32_t)opcode)
        defer("watchdog record opcode %02x, expected %02x for its line", op, opcode);
      if (count != overflow) defer("watchdog record OVERFLOW %u, expected %u", count, overflow);
    });
  }

  // Check the protocol record that late snoop answers leave, and clear it
  void expect_protocol_record() {
    act("", [this](Env& e) {
      uint32_t s = EHN_ERR_SRC_PROTO;
      e.apb.push_read(EHN_ERR_STATUS(s), &proto_status);
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    act("", [this](Env&) {
      if (!(proto_status & EHN_ERR_STATUS_VALID))
        defer("no protocol record after the late snoop answers");
      else
        note("protocol record status %08x", proto_status);
    });
  }

  // Memory took no write of the line since the writes were counted
  void expect_no_write(uint64_t line) {
    act("", [this, line](Env&) {
      if (memory_writes[line])
        defer("memory took %d writes of line %llx, whose dirty copy was dropped", memory_writes[line],
              (unsigned long long)line);
    });
  }

  // Hold back the SNP credits and use up those that the slice holds: as many caches as it has credits share a
  // line, which another cache then reads unique
  void use_snoop_credits(uint64_t line, int first_sharer, int reader) {
    auto holders = std::make_shared<int>(0);
    act("caches share a line", [line, first_sharer](Env& e) {
      for (int r = first_sharer; r < first_sharer + LINK_CREDITS; r++)
        if (e.rnf[r]->issue(REQ_READ_SHARED, line, true, 0) < 0) fail("RN-F %d's ReadShared not issued", r);
    });
    wait_quiet();
    act("the partner keeps back the SNP credits", [line, first_sharer, holders](Env& e) {
      *holders = 0;
      for (int r = first_sharer; r < first_sharer + LINK_CREDITS; r++) *holders += e.rnf[r]->state_of(line) != LS_I;
      e.credit_hold = 1u << CH_SNP;
      note("%d caches hold the line, the slice holds %d SNP credits", *holders, e.out_credits(CH_SNP));
      if (*holders != e.out_credits(CH_SNP))
        fail("%d sharers for %d SNP credits, so the next snoops do not use every credit", *holders,
             e.out_credits(CH_SNP));
    });
    act("a ReadUnique of the line snoops every sharer", [line, reader](Env& e) {
      if (e.rnf[reader]->issue(REQ_READ_UNIQUE, line, true, 0) < 0) fail("RN-F %d's ReadUnique not issued", reader);
    });
    wait_quiet();
    act("", [line, reader](Env& e) {
      if (!is_unique(e.rnf[reader]->state_of(line)))
        fail("RN-F %d holds the shared line in %s", reader, state_name(e.rnf[reader]->state_of(line)));
      if (e.out_credits(CH_SNP)) fail("the slice still holds %d SNP credits", e.out_credits(CH_SNP));
    });
  }

  // The line is served clean once the containment is cleared
  void expect_served(int requester, uint64_t line) {
    act("", [requester, line](Env& e) {
      if (e.rnf[requester]->issue(REQ_READ_UNIQUE, line, true, 0) < 0) fail("ReadUnique not issued");
    });
    wait_quiet();
    act("", [this, requester, line](Env& e) {
      const Txn* t = last(*e.rnf[requester], line);
      if (!t || t->op != REQ_READ_UNIQUE || t->rpoison || t->rerr != ERR_OK)
        defer("the ReadUnique of line %llx after the clears was not served clean", (unsigned long long)line);
    });
  }
};

// The partner keeps back the SNP credits, so the SnpUnique of C's ReadUnique to B's dirty line is decided but
// cannot leave the slice before the expiry. The entry still sends the containment pass. Once the credits
// return, B gets the snoop and its dirty answer is dropped, so the next read broadcasts and comes poisoned.
struct UnsentSnoopTest : RecordCase {
  uint64_t released_at = 0, answer_at = 0;

  void configure(Config& cfg) override {
    RecordCase::configure(cfg);
    idle_link(cfg);
    cfg.snoop_keep = true;
  }

  void build(Env& env) override {
    env.rnf[1]->snoop_answered = [this](const SnpFlit& f, const SnpAnswer&, uint64_t at) {
      if ((f.addr >> 3) == y && !answer_at) answer_at = at;
    };
    prologue(0);
    set_modes(0, policy_all(EHN_POLICY_ALL));
    fill_slc(y);
    act("B takes the line dirty", [](Env&) {});
    take_dirty(1, y);
    wait_quiet();
    exempt(y);

    // Use up the SNP credits with E's ReadUnique of another line that RN-Fs 16 to 31 share
    use_snoop_credits(x, 16, 4);

    // The expiring request
    act("C ReadUnique of B's line, its snoop waits for a credit", [this](Env& e) {
      snoops.clear();
      armed_at = e.now;
      count_writes = true;
      memory_writes.clear();
      if (e.rnf[2]->issue(REQ_READ_UNIQUE, y, true, 0, true) < 0) fail("C's ReadUnique not issued");
    });
    expect_record({{y, REQ_READ_UNIQUE}}, 0, "the snoop held for a credit");
    act("", [this](Env& e) {
      e.refm->contain(y);
      if (first_snoop(1, y)) defer("B was snooped before the SNP credits returned");
      if (e.out_credits(CH_SNP)) defer("the slice got SNP credits while they were held back");
    });
    wait_for("C's completion", [this](Env& e) { return !e.rnf[2]->busy(y); }, 1000);
    act("", [this](Env& e) {
      const Txn* t = last(*e.rnf[2], y);
      if (!t || t->op != REQ_READ_UNIQUE) {
        fail("C's ReadUnique did not complete");
        return;
      }
      note("C's ReadUnique completed %+lld cycles from the interrupt", (long long)t->done_at - (long long)irq_at);
      if (t->done_at + COMPLETION_SLACK < irq_at)
        defer("C's ReadUnique completed %llu cycles before the expiry", (unsigned long long)(irq_at - t->done_at));
    });
    expect_fence(true, "after an expiry with a snoop decided and not sent");

    // Requests to the absorbed line complete through the error flow without a snoop
    act("RN-I ReadOnce of the line while the snoop waits", [this](Env& e) {
      if (e.rni[0]->issue(REQ_READ_ONCE, y, false, 0, true) < 0) fail("RN-I ReadOnce not issued");
    });
    wait_for("the RN-I ReadOnce", [this](Env& e) { return !e.rni[0]->busy(y); }, 1000);

    // The snoop leaves once the credits return, and B's dirty answer is dropped
    act("the SNP credits return", [this](Env& e) {
      e.credit_hold = 0;
      released_at = e.now;
    });
    wait_for("B's answer", [this](Env& e) { return answer_at && e.now > answer_at + 200; }, 2000);
    act("", [this](Env& e) {
      const SnoopSeen* s = first_snoop(1, y);
      if (!s) {
        fail("B was never snooped for the line");
        return;
      }
      note("B got %s txn %02x %llu cycles after the credits returned, and answered %llu cycles later",
           snp_op_name(s->op), s->txn, (unsigned long long)(s->cycle - released_at),
           (unsigned long long)(answer_at - s->cycle));
      if (s->cycle < released_at) defer("B's snoop left before the SNP credits returned");
      if (e.rnf[1]->state_of(y) != LS_I) defer("B holds the line in %s after its answer", state_name(e.rnf[1]->state_of(y)));

      // B's dirty data is lost, so any value of the line is accepted from here
      e.refm->make_invalid_done(y);
    });
    expect_protocol_record();
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
    absorb_clear();

    // No cache holds the line, and the SLC copy must be gone
    act("D ReadShared of the line", [this](Env& e) {
      snoops.clear();
      if (e.rnf[3]->issue(REQ_READ_SHARED, y, true, 0) < 0) fail("D's ReadShared not issued");
    });
    wait_quiet();
    expect_broadcast(3, y, true);
    expect_poisoned_read(3, y, REQ_READ_SHARED);
    expect_no_write(y);
    act("", [this](Env&) { count_writes = false; });

    clear_containment({y});
    expect_served(6, y);
    set_modes(0, 0);
    finish();
  }
};

// Four requests to four dirty lines in different sets are allocated between the same two ticks, and every
// owner answers after the expiry: two ReadUniques, which complete with CompData on the DAT channel, and two
// WriteUniqueFulls, which had CompDBIDResp and owe nothing at the expiry. All four expire in one cycle, and
// each must send its own containment pass.
struct SameTickTest : RecordCase {
  // Issue the requests this many cycles after a tick, far from the next one
  static constexpr uint64_t TICK_OFFSET = 64;

  struct Expiring {
    int requester;  // RN-F index, or -1 for the RN-I
    int op;
    int owner;
    int spare;  // spare line index
    uint64_t line = 0;
    uint64_t answered_at = 0;
  };
  std::vector<Expiring> flows = {{2, REQ_READ_UNIQUE, 1, 2},
                                 {3, REQ_READ_UNIQUE, 5, 4},
                                 {-1, REQ_WRITE_UNIQUE_FULL, 8, 5},
                                 {9, REQ_WRITE_UNIQUE_FULL, 10, 6}};
  std::vector<uint64_t> lines;
  uint64_t phase = 0;
  bool late = false;

  void configure(Config& cfg) override {
    RecordCase::configure(cfg);
    for (auto& f : flows) {
      f.line = spare_line(cfg, f.spare);
      lines.push_back(f.line);
      if (f.line != y) cfg.footprint.push_back(f.line);
    }
  }

  static Requester* requester_of(Env& e, const Expiring& f) {
    return f.requester < 0 ? e.rni[0].get() : e.rnf[f.requester].get();
  }

  void hooks(Env& env) {
    env.rnf[2]->comp_ack_delay = [this](const Txn& t) {
      return t.line == x && t.op == REQ_READ_SHARED ? ACK_HOLD : -1;
    };
    for (auto& flow : flows) {
      Requester* owner = env.rnf[flow.owner].get();
      uint64_t line = flow.line;
      uint64_t* at = &flow.answered_at;
      owner->snoop_delay = [this, line](const SnpFlit& f) {
        return late && (f.addr >> 3) == line ? (int)(UNIT * (limit + 4)) : -1;
      };
      owner->snoop_answered = [this, line, at](const SnpFlit& f, const SnpAnswer&, uint64_t cycle) {
        if (late && (f.addr >> 3) == line && !*at) *at = cycle;
      };
    }
  }

  void build(Env& env) override {
    hooks(env);
    prologue(0);
    set_modes(0, policy_all(EHN_POLICY_ALL));
    for (auto& f : flows) fill_slc(f.line);
    act("the owners take the four lines dirty", [](Env&) {});
    for (auto& f : flows) take_dirty(f.owner, f.line);
    wait_quiet();
    for (auto& f : flows) exempt(f.line);

    // Find the tick's phase from an expiry that contains nothing
    act("C ReadShared of another line, C withholds its CompAck", [this](Env& e) {
      armed_at = e.now;
      if (e.rnf[2]->issue(REQ_READ_SHARED, x, true, 0) < 0) fail("C's ReadShared not issued");
    });
    expect_record({{x, REQ_READ_SHARED}}, 0, "the withheld CompAck");
    act("", [this](Env& e) {
      phase = irq_at % UNIT;
      e.rnf[2]->discard_comp_acks(x);
    });
    expect_fence(false, "after an expiry with every snoop answered");
    absorb_clear();

    // The four requests, between the same two ticks
    wait_for("", [this](Env& e) { return (e.now + UNIT - phase) % UNIT == TICK_OFFSET; }, 2 * UNIT);
    act("two ReadUniques and two WriteUniqueFulls in one cycle, the owners answer after the expiry",
        [this](Env& e) {
          snoops.clear();
          late = true;
          armed_at = e.now;
          count_writes = true;
          memory_writes.clear();
          for (auto& f : flows) {
            bool read = f.op == REQ_READ_UNIQUE;
            if (requester_of(e, f)->issue(f.op, f.line, read, 0, read) < 0)
              fail("%s of line %llx not issued", req_op_name(f.op), (unsigned long long)f.line);
          }
        });
    std::vector<std::pair<uint64_t, int>> expiries;
    for (auto& f : flows) expiries.push_back({f.line, f.op});
    expect_record(expiries, (uint32_t)flows.size() - 1, "the four unanswered snoops");
    act("", [this](Env& e) {
      for (auto& f : flows) e.refm->contain(f.line);
    });
    wait_for("the requests' completions", [this](Env& e) {
      for (auto& f : flows)
        if (requester_of(e, f)->busy(f.line)) return false;
      return true;
    }, 1000);
    act("", [this](Env& e) {
      for (auto& f : flows) {
        const Txn* t = last(*requester_of(e, f), f.line);
        if (!t || t->op != f.op) {
          fail("the %s of line %llx did not complete", req_op_name(f.op), (unsigned long long)f.line);
          return;
        }
        note("the %s of line %llx completed %+lld cycles from the interrupt", req_op_name(f.op),
             (unsigned long long)f.line, (long long)t->done_at - (long long)irq_at);
        if (f.op == REQ_READ_UNIQUE && t->done_at + COMPLETION_SLACK < irq_at)
          defer("the ReadUnique of line %llx completed %llu cycles before the expiry", (unsigned long long)f.line,
                (unsigned long long)(irq_at - t->done_at));
      }
    });
    expect_fence(true, "after four expiries with a snoop outstanding");

    // A later tick must log nothing more, so every expiry was in the record's one report
    wait_cycles(2 * UNIT);
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();

    // The owners' late answers are dropped, and the lines' values are lost
    wait_for("the owners' late answers", [this](Env& e) {
      uint64_t last_answer = 0;
      for (auto& f : flows) {
        if (!f.answered_at) return false;
        last_answer = std::max(last_answer, f.answered_at);
      }
      return e.now > last_answer + 200;
    }, 4 * UNIT * limit);
    act("", [this](Env& e) {
      late = false;
      for (auto& f : flows) {
        note("RN-F %d answered for line %llx %llu cycles after the request", f.owner, (unsigned long long)f.line,
             (unsigned long long)(f.answered_at - armed_at));
        if (e.rnf[f.owner]->state_of(f.line) != LS_I)
          defer("RN-F %d holds line %llx in %s after its answer", f.owner, (unsigned long long)f.line,
                state_name(e.rnf[f.owner]->state_of(f.line)));
        e.refm->make_invalid_done(f.line);
      }
    });
    expect_protocol_record();
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
    absorb_clear();

    // The next request to each line broadcasts and finds no copy
    act("E ReadShared of the four lines", [this](Env& e) {
      snoops.clear();
      for (auto& f : flows)
        if (e.rnf[4]->issue(REQ_READ_SHARED, f.line, true, 0) < 0) fail("E's ReadShared not issued");
    });
    wait_quiet();
    for (uint64_t line : lines) {
      expect_broadcast(4, line, true);
      expect_poisoned_read(4, line, REQ_READ_SHARED);
      expect_no_write(line);
    }
    act("", [this](Env&) { count_writes = false; });

    clear_containment(lines);
    for (uint64_t line : lines) expect_served(6, line);
    set_modes(0, 0);
    finish();
  }
};

// The SNP credits are held back while 32 ReadUniques to lines that 16 owners hold dirty arrive between the
// same two ticks. The snoop engine takes the first of their snoops, and the tag pipe holds back the other
// requests until the engine has room. The credits return at an offset from the expiry, so that the requests
// held back enter the tag pipe one after another around the expiry. A snooped owner answers only after the
// expiry, so its dirty data is dropped and its line must be contained. An owner never snooped keeps its line.
struct QueuedSnoopTest : RecordCase {
  static constexpr int LINES = 32;
  static constexpr int OWNERS = 16;
  static constexpr uint64_t TICK_OFFSET = 32;

  // Reads of the lines at a time afterwards. Each broadcast takes a cycle per RN-F, and a read must not wait
  // past the short watchdog limit.
  static constexpr int READ_BATCH = 8;

  struct Round {
    int offset;    // return of the credits relative to the predicted interrupt
    bool measure;  // credits returned long after the expiry, to find the expiry's timing
    std::vector<uint64_t> lines;
    uint64_t issued_at = 0, released_at = 0, irq_at = 0;
    std::vector<bool> snooped;
  };
  std::vector<Round> rounds;
  std::map<uint64_t, size_t> round_of;
  uint64_t phase = 0, expiry_after_issue = 0;
  bool late = false;

  QueuedSnoopTest() {
    limit = 3;
    rounds.push_back({0, true});
    rounds.push_back({0, true});
    for (int d : {-32, -12, -6, 0}) rounds.push_back({d, false});
  }

  // RN-Fs 0 to 15 own the lines, and RN-Fs 16 to 31 read them
  static int owner(int i) { return i % OWNERS; }
  static int reader(int i) { return OWNERS + i % OWNERS; }

  void configure(Config& cfg) override {
    RecordCase::configure(cfg);
    idle_link(cfg);
    cfg.snoop_keep = true;
    for (size_t r = 0; r < rounds.size(); r++) {
      for (int i = 0; i < LINES; i++) {
        uint64_t line = region_line(cfg, 7000 + 17 * (r * LINES + (uint64_t)i));
        rounds[r].lines.push_back(line);
        round_of[line] = r;
        cfg.footprint.push_back(line);
      }
      rounds[r].snooped.assign(LINES, false);
    }
  }

  void hooks(Env& env) {
    for (int k = 0; k < OWNERS; k++)
      env.rnf[k]->snoop_delay = [this](const SnpFlit& f) {
        return late && round_of.count(f.addr >> 3) ? (int)(UNIT * (limit + 2)) : -1;
      };
  }

  // Give each owner two of the round's lines in UD
  void take_lines(size_t r) {
    act("", [this, r](Env& e) {
      for (int i = 0; i < LINES; i++)
        if (e.rnf[owner(i)]->issue(REQ_READ_UNIQUE, rounds[r].lines[i], true, 0) < 0)
          fail("RN-F %d's ReadUnique not issued", owner(i));
    });
    wait_quiet();
    act("", [this, r](Env& e) {
      for (int i = 0; i < LINES; i++) {
        uint64_t line = rounds[r].lines[i];
        if (!is_unique(e.rnf[owner(i)]->state_of(line))) {
          fail("RN-F %d holds line %llx in %s", owner(i), (unsigned long long)line,
               state_name(e.rnf[owner(i)]->state_of(line)));
          return;
        }
        e.rnf[owner(i)]->store(line, true);
        e.sf_exempt_sets.insert(line & (uint64_t)(e.cfg.sf_sets - 1));
      }
    });
  }

  void issue(Env& e, size_t r) {
    Round& w = rounds[r];
    snoops.clear();
    late = true;
    armed_at = w.issued_at = e.now;
    count_writes = true;
    memory_writes.clear();
    for (int i = 0; i < LINES; i++)
      if (e.rnf[reader(i)]->issue(REQ_READ_UNIQUE, w.lines[i], true, 0, true) < 0)
        fail("RN-F %d's ReadUnique not issued", reader(i));
  }

  void release(Env& e, size_t r) {
    e.credit_hold = 0;
    rounds[r].released_at = e.now;
  }

  // Sort the lines by whether their owner was snooped, and take the snooped ones as contained
  void sort_lines(Env& e, size_t r) {
    Round& w = rounds[r];
    int snooped = 0;
    for (int i = 0; i < LINES; i++) {
      uint64_t line = w.lines[i];
      const SnoopSeen* s = first_snoop(owner(i), line);
      w.snooped[i] = s != nullptr;
      LineState held = e.rnf[owner(i)]->state_of(line);
      if (s) {
        snooped++;
        if (s->cycle < w.released_at) defer("line %llx: its owner was snooped before the SNP credits returned",
                                            (unsigned long long)line);
        if (held != LS_I) defer("line %llx: its owner holds it in %s after its answer", (unsigned long long)line,
                                state_name(held));
        e.refm->make_invalid_done(line);
        e.refm->contain(line);
      } else if (held != LS_UD) {
        defer("line %llx: its owner was never snooped but holds it in %s", (unsigned long long)line,
              state_name(held));
      }
    }
    note("round %zu: credits returned %+lld cycles from the interrupt, %d of %d owners snooped", r,
         (long long)w.released_at - (long long)w.irq_at, snooped, LINES);
    if (w.measure && snooped == LINES)
      fail("the snoop engine took all %d snoops, so no request waited for room in it", LINES);
  }

  // A snooped line broadcasts and comes poisoned. Any other line comes from its owner, checked by the reference.
  void judge(Env& e, size_t r) {
    Round& w = rounds[r];
    int contained = 0;
    for (int i = 0; i < LINES; i++) {
      uint64_t line = w.lines[i];
      const Txn* t = last(*e.rnf[reader(i)], line);
      if (!t || t->op != REQ_READ_SHARED) {
        fail("RN-F %d's ReadShared of line %llx did not complete", reader(i), (unsigned long long)line);
        return;
      }
      if (memory_writes[line])
        defer("memory took %d writes of line %llx since the ReadUniques", memory_writes[line],
              (unsigned long long)line);
      bool poisoned = t->data_src == e.cfg.slice_nid && t->rpoison == 0xff && t->rerr_beat[0] == ERR_DERR &&
                      t->rerr_beat[1] == ERR_DERR;
      if (!w.snooped[i]) {
        if (t->rpoison || t->rerr_beat[0] != ERR_OK || t->rerr_beat[1] != ERR_OK)
          defer("line %llx, whose owner was never snooped, came with poison %02x and RespErr %d and %d",
                (unsigned long long)line, t->rpoison, t->rerr_beat[0], t->rerr_beat[1]);
        continue;
      }
      int missed = 0;
      for (int k = 0; k < e.cfg.num_rnf; k++)
        if (k != reader(i) && !first_snoop(k, line)) missed++;
      if (missed || !poisoned) {
        defer("round %zu: line %llx lost its owner's dirty answer, but the read left %d RN-Fs unsnooped and came "
              "from node %u with poison %02x and RespErr %d and %d", r, (unsigned long long)line, missed,
              t->data_src, t->rpoison, t->rerr_beat[0], t->rerr_beat[1]);
        continue;
      }
      contained++;
    }
    note("round %zu: %d snooped lines contained", r, contained);
  }

  void round(size_t r) {
    const Round& w = rounds[r];
    std::string label = "round " + std::to_string(r) + ": ";
    label += w.measure ? "credits returned long after the expiry"
                       : "credits returned " + std::to_string(w.offset) + " cycles from the expiry";
    act(label, [](Env&) {});
    take_lines(r);
    use_snoop_credits(x, 16, 0);

    // Issue the ReadUniques at a fixed distance from the watchdog tick once its phase is known
    if (r > 0) wait_for("", [this](Env& e) { return (e.now + UNIT - phase) % UNIT == TICK_OFFSET; }, 2 * UNIT);
    act("", [this, r](Env& e) { issue(e, r); });
    if (w.measure) {
      wait_for("the watchdog interrupt", [this, r](Env&) { return rise_after(rounds[r].issued_at) != 0; },
               4 * UNIT * limit);
      wait_cycles(100);
      act("", [this, r](Env& e) {
        Round& m = rounds[r];
        m.irq_at = rise_after(m.issued_at);
        phase = m.irq_at % UNIT;
        expiry_after_issue = m.irq_at - m.issued_at;
        release(e, r);
      });
    } else {
      wait_for("", [this, r](Env& e) {
        const Round& m = rounds[r];
        return (long long)e.now >= (long long)(m.issued_at + expiry_after_issue) + m.offset;
      }, 4 * UNIT * limit);
      act("", [this, r](Env& e) { release(e, r); });
      wait_for("the watchdog interrupt", [this, r](Env&) { return rise_after(rounds[r].issued_at) != 0; },
               4 * UNIT * limit);
      act("", [this, r](Env&) { rounds[r].irq_at = rise_after(rounds[r].issued_at); });
    }

    // Every reader gets its completion, and every snooped owner answers
    wait_for("the completions and the owners' answers", [this, r](Env& e) {
      const Round& m = rounds[r];
      for (int i = 0; i < LINES; i++)
        if (e.rnf[reader(i)]->busy(m.lines[i])) return false;
      return e.now > m.released_at + UNIT * (limit + 2) + 600;
    }, UNIT * (limit + 4) + 4000);
    act("", [this, r](Env& e) { sort_lines(e, r); });
    std::vector<std::pair<uint64_t, int>> expiries;
    for (uint64_t line : rounds[r].lines) expiries.push_back({line, REQ_READ_UNIQUE});
    read_record(expiries, LINES - 1);
    expect_fence(true, "after expiries with snoops unanswered");
    act("", [](Env& e) { e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID); });
    wait_apb();
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
    act("", [this](Env&) { late = false; });
    absorb_clear();

    // Each reader reads its lines once more
    act("", [this](Env&) { snoops.clear(); });
    for (int first = 0; first < LINES; first += READ_BATCH) {
      act("", [this, r, first](Env& e) {
        for (int i = first; i < first + READ_BATCH; i++)
          if (e.rnf[reader(i)]->issue(REQ_READ_SHARED, rounds[r].lines[i], true, 0) < 0)
            fail("RN-F %d's ReadShared not issued", reader(i));
      });
      wait_quiet();
    }
    act("", [this, r](Env& e) { judge(e, r); });
    act("", [this](Env&) { count_writes = false; });
    clear_containment(w.lines);
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
  }

  void build(Env& env) override {
    hooks(env);
    prologue(0);
    set_modes(0, policy_all(EHN_POLICY_ALL));
    for (size_t r = 0; r < rounds.size(); r++) round(r);
    set_modes(0, 0);
    finish();
  }
};

TestRegistration reg_contain_snoop_queued("contain-snoop-queued", maker<QueuedSnoopTest>());
TestRegistration reg_contain_snoop_unsent("contain-snoop-unsent", maker<UnsentSnoopTest>());
TestRegistration reg_contain_same_tick("contain-same-tick", maker<SameTickTest>());

}  // namespace

}  // namespace ehn
