// Requester models

#include "ehn_tb_env.h"

namespace ehn {

// Legal snoop answers of the specification, by snoop, state and RetToSrc
std::vector<SnpAnswer> legal_snoop_answers(int op, LineState st, bool ret_to_src) {
  std::vector<SnpAnswer> a;
  const SnpAnswer drop{false, RESP_I, LS_I};

  if (st == LS_I || st == LS_UCE) {
    a.push_back(drop);
    return a;
  }

  // A partial dirty owner passes its valid bytes with SnpRespDataPtl, and keeps them only on SnpOnce
  if (st == LS_UDP) {
    if (op == SNP_MAKE_INVALID) {
      a.push_back(drop);
    } else if (op == SNP_ONCE) {
      a.push_back({true, RESP_UC, LS_UDP});
    } else {
      a.push_back({true, RESP_I_PD, LS_I});
    }
    return a;
  }

  bool dirty = is_dirty(st);
  switch (op) {
    case SNP_ONCE:
      if (st == LS_UC) {
        if (ret_to_src) a.push_back({true, RESP_UC, LS_UC});
        a.push_back(drop);
      } else if (st == LS_UD) {
        a.push_back({true, RESP_UC, LS_UD});
      } else if (st == LS_SC) {
        if (ret_to_src) a.push_back({true, RESP_SC, LS_SC});
        a.push_back(drop);
      } else if (st == LS_SD) {
        a.push_back({true, RESP_SD, LS_SD});
      }
      break;

    case SNP_CLEAN:
    case SNP_SHARED:
    case SNP_NOT_SHARED_DIRTY:
      if (dirty) {
        a.push_back({true, RESP_SD, LS_SD});
        if (op != SNP_CLEAN) a.push_back({true, RESP_I_PD, LS_I});
      } else {
        if (ret_to_src) {
          a.push_back({true, RESP_SC, LS_SC});
          a.push_back({true, RESP_I, LS_I});
        }
        a.push_back(drop);
      }
      break;

    case SNP_UNIQUE:
      if (dirty) {
        a.push_back({true, RESP_I_PD, LS_I});
      } else {
        if (ret_to_src) a.push_back({true, RESP_I, LS_I});
        a.push_back(drop);
      }
      break;

    case SNP_CLEAN_INVALID:
      if (dirty) {
        a.push_back({true, RESP_I_PD, LS_I});
      } else {
        a.push_back(drop);
      }
      break;

    case SNP_CLEAN_SHARED:
      if (st == LS_UD) {
        a.push_back({true, RESP_UC | RESP_PD, LS_UC});
        a.push_back({true, RESP_SC | RESP_PD, LS_SC});
      } else if (st == LS_SD) {
        a.push_back({true, RESP_SC | RESP_PD, LS_SC});
      } else if (st == LS_UC) {
        a.push_back({false, RESP_UC, LS_UC});
        a.push_back({false, RESP_SC, LS_SC});
        a.push_back(drop);
      } else {
        a.push_back({false, RESP_SC, LS_SC});
        a.push_back(drop);
      }
      break;

    case SNP_MAKE_INVALID:
      a.push_back(drop);
      break;

    default:
      break;
  }
  return a;
}

// Legal answers of an owner to a forwarding snoop, by the specification's table
std::vector<SnpAnswer> legal_fwd_answers(int op, LineState st) {
  std::vector<SnpAnswer> a;
  const SnpAnswer drop{false, RESP_I, LS_I};
  auto fwd = [&a](uint8_t final_resp, LineState next, uint8_t fwd_state) {
    SnpAnswer x{true, final_resp, next};
    x.fwd = true;
    x.fwd_state = fwd_state;
    a.push_back(x);
  };

  if (st == LS_I || st == LS_UCE || st == LS_UDP) {
    a.push_back(drop);
    return a;
  }
  bool dirty = is_dirty(st);
  switch (op) {
    case SNP_ONCE_FWD:
      if (st == LS_UD) {
        fwd(RESP_SD, LS_UD, RESP_I);
      } else if (st == LS_UC) {
        fwd(RESP_UC, LS_UC, RESP_I);
      } else if (st == LS_SC) {
        fwd(RESP_SC, LS_SC, RESP_I);
      } else {
        fwd(RESP_SD, LS_SD, RESP_I);
      }
      break;

    case SNP_CLEAN_FWD:
    case SNP_SHARED_FWD:
    case SNP_NOT_SHARED_DIRTY_FWD:
      if (dirty) {
        fwd(RESP_SD, LS_SD, RESP_SC);
        if (op != SNP_CLEAN_FWD && st == LS_UD) fwd(RESP_I, LS_I, RESP_UD_PD);
      } else {
        fwd(RESP_SC, LS_SC, RESP_SC);
        fwd(RESP_I, LS_I, RESP_SC);
        if (op != SNP_CLEAN_FWD && st == LS_UC) fwd(RESP_I, LS_I, RESP_UC);
      }
      break;

    case SNP_UNIQUE_FWD:
      fwd(RESP_I, LS_I, dirty ? RESP_UD_PD : RESP_UC);
      break;

    default:
      break;
  }
  return a;
}

Requester::Requester(Env& env, int idx, bool is_caching, uint32_t nid, uint64_t seed)
    : index(idx), caching(is_caching), node_id(nid), env_(env), rng_(seed) {}

void Requester::reset() {
  txns_.clear();
  busy_lines_.clear();
  cache_.clear();
  delayed_.clear();
  held_rsp_.clear();
  acks_in_flight.clear();
  pulls_.clear();
  pull_lines_.clear();
  stash_nid = -1;
  stash_nid_valid = true;
  lp[0] = Monitor();
  lp[1] = Monitor();
  next = ReqExtras();
  dvm_txns_.clear();
  dvm_rx_.clear();
  dvm_wait_.clear();
  dvm_credits_ = 0;
  dvm_sync_due_ = false;
  dvm_override = DvmAnswerOverride();
  for (int c = 0; c < 4; c++) {
    credits_[c] = 0;
    credit_wait_[c].clear();
  }
}

LineState Requester::state_of(uint64_t line) const {
  auto it = cache_.find(line);
  return it == cache_.end() ? LS_I : it->second.state;
}

int Requester::alloc_txn_id() {
  if (txns_.size() + dvm_txns_.size() >= 256) return -1;
  for (int tries = 0; tries < 1024; tries++) {
    int id = (int)rng_.below(256);
    if (!txns_.count(id) && !dvm_txns_.count(id)) return id;
  }
  for (int id = 0; id < 256; id++)
    if (!txns_.count(id) && !dvm_txns_.count(id)) return id;
  return -1;
}

static bool allocating(int op) {
  return op == REQ_READ_CLEAN || op == REQ_READ_SHARED || op == REQ_READ_NOT_SHARED_DIRTY ||
         op == REQ_READ_UNIQUE || op == REQ_MAKE_UNIQUE || op == REQ_CLEAN_UNIQUE;
}

int Requester::pending_allocs() const {
  int n = 0;
  for (auto& kv : txns_)
    if (allocating(kv.second.op) && !cache_.count(kv.second.line)) n++;
  return n;
}

int Requester::issue(int op, uint64_t line, bool exp_comp_ack, int qos_cls, bool expect_error,
                     uint64_t addr_override) {
  if (busy(line)) return -1;
  if (state_of(line) == LS_UDP && (op == REQ_EVICT || op == REQ_WRITE_EVICT_FULL || op == REQ_WRITE_CLEAN_FULL ||
                                   op == REQ_WRITE_BACK_FULL)) {
    fail("RN-F %d: %s of line %llx, which it holds in UDP", index, req_op_name(op), (unsigned long long)line);
    return -1;
  }
  int id = alloc_txn_id();
  if (id < 0) return -1;
  Txn& t = txns_[id];
  t.id = id;
  t.op = op;
  t.line = line;
  t.addr = addr_override ? addr_override : env_.line_addr(line);
  t.exp_comp_ack = exp_comp_ack;
  t.qos = (qos_cls & 3) << 2 | (int)rng_.below(4);
  t.expect_error = expect_error;
  t.first_issue = env_.now;
  t.serial = ++serial_;
  t.state_at_issue = state_of(line);
  t.excl = next.excl;
  t.lpid = next.lpid;
  t.size = next.size;
  t.atomic_op = next.atomic_op;
  if (is_atomic(op) && !addr_override) t.addr = env_.line_addr(line) + (uint64_t)next.offset;
  next = ReqExtras();
  if (stash_nid >= 0) {
    t.stash_nid = (uint32_t)stash_nid;
    t.stash_valid = stash_nid_valid;
  }
  stash_nid = -1;
  stash_nid_valid = true;
  if (is_stash(op) && !expect_error) env_.refm->stash_request(node_id, id, op, line, t.stash_nid, t.stash_valid);
  busy_lines_.insert(line);
  op_count[op]++;

  // Prepare write data
  if (is_write_unique(op)) {
    for (int i = 0; i < LINE_BYTES; i++) t.wdata.b[i] = (uint8_t)rng_.next();
    if (is_partial_write(op)) {
      do {
        t.wmask = rng_.next() & rng_.next();
        if (rng_.one_in(4)) t.wmask &= 0xffffffffull << (32 * rng_.below(2));
      } while (t.wmask == 0);
    } else {
      t.wmask = ~0ull;
    }
  }

  // An atomic sent without an operand (the error flow) carries 8 bytes at the address
  if (is_atomic(op)) {
    t.wmask = 0xff;
    for (int i = 0; i < 8; i++) t.wdata.b[i] = (uint8_t)rng_.next();
  }

  // Evict gives the line up at once
  if (op == REQ_EVICT && !expect_error) cache_.erase(line);

  send_req(t);
  return id;
}

int Requester::issue_excl(int op, uint64_t line, int lpid, bool exp_comp_ack) {
  Monitor& m = lp[lpid & 1];
  if (m.busy || busy(line)) return -1;
  next = ReqExtras();
  next.excl = true;
  next.lpid = lpid;
  int id = issue(op, line, exp_comp_ack, qos_class);
  if (id >= 0) {
    m.busy = true;
    m.store_due = false;
  }
  return id;
}

int Requester::issue_atomic(int op, uint64_t line, int offset, int size, int atomic_op, const LineData& operand) {
  if (busy(line)) return -1;
  next = ReqExtras();
  next.size = size;
  next.offset = offset;
  next.atomic_op = atomic_op;
  int id = issue(op, line, false, qos_class);
  if (id < 0) return id;

  // Operand bytes where the shape puts them, else the bytes at the address up to the end of the beat
  Txn& t = txns_[id];
  AtomicShape sh = atomic_shape(op, size, offset);
  int lo = sh.legal ? sh.base : offset;
  int n = sh.legal ? sh.sent : std::min(1 << std::min(size, 5), 32 - (offset & 31));
  t.wmask = 0;
  for (int i = lo; i < lo + n && i < LINE_BYTES; i++) t.wmask |= 1ull << i;
  t.wdata = operand;
  return id;
}

int Requester::issue_stash(int op, uint64_t line, int target, bool exp_comp_ack, bool target_valid) {
  if (busy(line)) return -1;
  bool valid_flag = target_valid;
  stash_nid = target >= 0 ? target : random_stash_target(&valid_flag);
  stash_nid_valid = valid_flag;
  return issue(op, line, exp_comp_ack, qos_class);
}

// A valid target most of the time, else the requester itself, an I/O node, a disabled RN-F or no target
int Requester::random_stash_target(bool* valid_flag) {
  const Config& c = env_.cfg;
  *valid_flag = true;
  std::vector<int> enabled, disabled;
  for (auto& r : env_.rnf) {
    if (r.get() == this) continue;
    (c.stash_en >> r->index & 1 ? enabled : disabled).push_back((int)r->node_id);
  }
  if (!enabled.empty() && !rng_.chance(c.stash_invalid_prob)) return enabled[rng_.below((uint32_t)enabled.size())];
  switch (rng_.below(4)) {
    case 0:
      if (caching) return (int)node_id;
      break;
    case 1:
      if (!disabled.empty()) return disabled[rng_.below((uint32_t)disabled.size())];
      break;
    case 2:
      *valid_flag = false;
      return enabled.empty() ? (int)c.rnf_base : enabled[rng_.below((uint32_t)enabled.size())];
    default:
      break;
  }
  return (int)(c.rni_base + rng_.below(NUM_RNI));
}

void Requester::excl_outcome(Txn& t, bool pass) {
  t.excl_result = pass ? 1 : 0;
  (pass ? excl_pass : excl_fail)++;
  env_.counters[pass ? "excl_pass" : "excl_fail"]++;

  // Retry a failed store up to twice, because the failure set the slot
  Monitor& m = lp[t.lpid & 1];
  if (!pass && random_traffic && m.retries < 2) {
    m.retries++;
    m.store_due = true;
    m.line = t.line;
    m.due = env_.now + rng_.range(1, 20);
  } else {
    m.retries = 0;
  }
}

// Exclusive store after an exclusive load: CleanUnique from a shared copy, WriteNoSnp without one
void Requester::exclusive_store(int lpid) {
  Monitor& m = lp[lpid & 1];
  if (busy(m.line)) return;
  m.store_due = false;
  LineState st = state_of(m.line);
  if (st == LS_SC || st == LS_SD) {
    issue_excl(REQ_CLEAN_UNIQUE, m.line, lpid, true);
  } else if (st == LS_I) {
    int op = rng_.one_in(2) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
    issue_excl(op, m.line, lpid, rng_.chance(0.5));
  } else if (is_unique(st) && st != LS_UCE) {
    store(m.line, rng_.one_in(2));
  }
}

void Requester::random_exclusive(uint64_t line) {
  int lpid = (int)rng_.below(2);
  if (lp[lpid].busy || lp[lpid].store_due) lpid ^= 1;
  if (lp[lpid].busy || lp[lpid].store_due) return;
  static const int loads[] = {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_NO_SNP};
  int op = loads[rng_.below(4)];
  lp[lpid].retries = 0;
  issue_excl(op, line, lpid, op != REQ_READ_NO_SNP || rng_.chance(0.5));
}

void Requester::random_atomic(uint64_t line) {
  static const int ops[] = {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
  int op = ops[rng_.below(4)];
  int size = op == REQ_ATOMIC_COMPARE ? rng_.range(1, 4) : rng_.range(0, 3);
  int bytes = op == REQ_ATOMIC_COMPARE ? (1 << size) / 2 : 1 << size;
  int offset = (int)rng_.below(LINE_BYTES / bytes) * bytes;
  LineData operand;
  for (int i = 0; i < LINE_BYTES; i++) operand.b[i] = (uint8_t)rng_.next();

  // Copy the line's own bytes now and then, so that compares match and max and min see equal values
  if (rng_.one_in(3)) {
    LineData cur = env_.refm->current(line);
    for (int i = 0; i < bytes; i++) operand.b[offset + i] = cur.b[offset + i];
  }
  issue_atomic(op, line, offset, size, (int)rng_.below(8), operand);
}

void Requester::complete_atomic(Txn& t) {
  atomics_done++;
  const LineData* ret = t.op == REQ_ATOMIC_STORE ? nullptr : &t.rdata;
  env_.refm->check_atomic(caching ? "RN-F" : "RN-I", index, t, t.wdata, ret);
  if (t.op != REQ_ATOMIC_STORE) {
    int want = t.want_derr ? ERR_DERR : ERR_OK;
    if (t.rerr != want || t.rresp != RESP_I)
      fail("RN %u: %s txn %02x line %llx got CompData %s RespErr %d, expected I and %d", node_id, req_op_name(t.op),
           t.id, (unsigned long long)t.line, resp_name(t.rresp), t.rerr, want);
  }
  env_.refm->monitor_clear(t.line);
}

void Requester::send_req(Txn& t) {
  ReqFlit f;
  f.qos = t.qos;
  f.tgt_id = env_.cfg.slice_nid;
  f.src_id = node_id;
  f.txn_id = t.id;
  f.opcode = t.op;
  f.size = 6;
  f.addr = t.addr;
  f.allow_retry = t.with_credit ? 0 : 1;
  f.pcrd_type = t.with_credit ? t.pcrd_type : 0;
  f.exp_comp_ack = t.exp_comp_ack;
  f.size = (uint32_t)t.size;
  f.excl = t.excl;
  f.lpid = (uint32_t)t.lpid;
  f.atomic_op = (uint32_t)t.atomic_op;
  f.stash_nid = t.stash_nid;
  f.stash_nid_valid = t.stash_valid;
  t.issue = env_.now;
  int hold = req_delay ? req_delay(t) : 0;
  if (hold > 0) {
    delayed_.push_back({env_.now + hold, CH_REQ, f.pack(), t.line, false});
    return;
  }
  env_.send(CH_REQ, f.pack());
  debug("RN%s%d req %s txn %02x line %llx ack %d retry %d", caching ? "F" : "I", index, req_op_name(t.op), t.id,
        (unsigned long long)t.line, t.exp_comp_ack, f.allow_retry);
}

void Requester::send_comp_ack(Txn& t) {
  RspFlit f;
  f.tgt_id = t.home;
  f.src_id = node_id;
  f.txn_id = t.ack_dbid;
  f.opcode = RSP_COMP_ACK;
  uint64_t at = env_.now + rng_.below(env_.cfg.comp_ack_delay_max + 1);
  int hold = comp_ack_delay ? comp_ack_delay(t) : -1;
  if (hold >= 0) at = env_.now + (uint64_t)hold;
  debug("RN %u CompAck txn %02x line %llx due %llu", node_id, f.txn_id, (unsigned long long)t.line,
        (unsigned long long)at);
  delayed_.push_back({at, CH_RSP, f.pack(), t.line, true});
  acks_in_flight[t.line]++;
}

void Requester::release_comp_acks(uint64_t line) {
  for (auto& d : delayed_)
    if (d.is_ack && d.line == line && d.at > env_.now) d.at = env_.now;
}

void Requester::release_snoop_answers(uint64_t line) {
  for (auto& d : delayed_)
    if (!d.is_ack && !d.mesh && d.chan != CH_REQ && d.line == line && d.at > env_.now) d.at = env_.now;
}

void Requester::discard_comp_acks(uint64_t line) {
  for (auto it = delayed_.begin(); it != delayed_.end();) {
    if (it->is_ack && it->line == line) {
      it = delayed_.erase(it);
    } else {
      ++it;
    }
  }
  acks_in_flight.erase(line);
}

void Requester::abandon(int txn_id) {
  auto it = txns_.find(txn_id);
  if (it == txns_.end()) {
    fail("RN %u: no txn %02x to abandon", node_id, txn_id);
    return;
  }
  debug("RN%s%d abandons %s txn %02x line %llx", caching ? "F" : "I", index, req_op_name(it->second.op), txn_id,
        (unsigned long long)it->second.line);
  busy_lines_.erase(it->second.line);
  txns_.erase(it);
}

void Requester::set_write_poison(int txn_id, uint8_t poison) {
  auto it = txns_.find(txn_id);
  if (it == txns_.end() || it->second.data_sent) {
    fail("RN %u: no write txn %02x waiting to send data", node_id, txn_id);
    return;
  }
  it->second.wpoison = poison;
}

void Requester::set_write_data(int txn_id, const LineData& data, uint64_t mask) {
  auto it = txns_.find(txn_id);
  if (it == txns_.end() || it->second.data_sent || !(is_write_unique(it->second.op) || is_atomic(it->second.op))) {
    fail("RN %u: no write txn %02x waiting to send data", node_id, txn_id);
    return;
  }
  it->second.wdata = data;
  it->second.wmask = mask;
}

void Requester::set_want_derr(int txn_id) {
  auto it = txns_.find(txn_id);
  if (it == txns_.end() || !is_atomic(it->second.op)) {
    fail("RN %u: no atomic txn %02x", node_id, txn_id);
    return;
  }
  it->second.want_derr = 1;
}

void Requester::set_maybe_error(int txn_id) {
  auto it = txns_.find(txn_id);
  if (it == txns_.end() || !is_read_op(it->second.op) || it->second.beat_seen[0] || it->second.beat_seen[1]) {
    fail("RN %u: no read txn %02x waiting for data", node_id, txn_id);
    return;
  }
  it->second.maybe_error = true;
}

void Requester::mark_dropped(int txn_id) {
  auto it = txns_.find(txn_id);
  if (it == txns_.end()) {
    fail("RN %u: no txn %02x to mark as dropped", node_id, txn_id);
    return;
  }
  it->second.expect_error = true;
}

const Txn* Requester::txn(int txn_id) const {
  auto it = txns_.find(txn_id);
  return it == txns_.end() ? nullptr : &it->second;
}

int Requester::pending_op(uint64_t line) const {
  for (auto& kv : txns_)
    if (kv.second.line == line) return kv.second.op;
  return -1;
}

void Requester::finish(Txn& t) {
  // Sum the REQ to completion latency by opcode
  std::string op = req_op_name(t.op);
  env_.counters["latency_count_" + op]++;
  env_.counters["latency_sum_" + op] += env_.now - t.issue;
  if (t.first_data_at) env_.counters["latency_data_sum_" + op] += t.first_data_at - t.issue;
  debug("RN%s%d done %s txn %02x line %llx", caching ? "F" : "I", index, req_op_name(t.op), t.id,
        (unsigned long long)t.line);
  busy_lines_.erase(t.line);
  completed++;
  env_.note_progress();
  t.done_at = env_.now;
  if (t.excl) lp[t.lpid & 1].busy = false;
  if (on_done) on_done(t);
  txns_.erase(t.id);
}

void Requester::store(uint64_t line, bool full) {
  auto it = cache_.find(line);
  if (it == cache_.end() || !is_unique(it->second.state)) {
    fail("RN-F %d: store to line %llx without unique state", index, (unsigned long long)line);
    return;
  }
  CacheLine& c = it->second;
  uint64_t mask = ~0ull;
  if (!full) {
    mask = rng_.next() & rng_.next() & rng_.next();
    if (!mask) mask = 1ull << rng_.below(64);
  }
  if (c.state == LS_UCE && !env_.cfg.allow_udp) mask = ~0ull;
  store_mask(line, mask);
}

void Requester::store_mask(uint64_t line, uint64_t mask) {
  auto it = cache_.find(line);
  if (it == cache_.end() || !is_unique(it->second.state) || mask == 0) {
    fail("RN-F %d: store of bytes %016llx to line %llx without unique state", index, (unsigned long long)mask,
         (unsigned long long)line);
    return;
  }
  CacheLine& c = it->second;
  if (c.state == LS_UCE && !env_.cfg.allow_udp && mask != ~0ull)
    fail("RN-F %d: partial store to line %llx in UCE with UDP off", index, (unsigned long long)line);
  LineData nd = c.data;
  for (int i = 0; i < LINE_BYTES; i++)
    if (mask >> i & 1) nd.b[i] = (uint8_t)rng_.next();
  c.data = nd;
  c.dirtied = env_.now;
  for (int g = 0; g < 8; g++)
    if ((mask >> (8 * g) & 0xff) == 0xff) c.poison &= ~(1u << g);
  if (c.state == LS_UC || c.state == LS_UD) {
    c.state = LS_UD;
  } else if (c.state == LS_UCE || c.state == LS_UDP) {
    c.dirty_mask |= mask;
    c.state = c.dirty_mask == ~0ull ? LS_UD : LS_UDP;
  }
  env_.refm->store(index, line, nd, mask);
  op_count[OP_STORE]++;
}

int Requester::pick_weighted(const std::vector<int>& ops) {
  const auto& w = caching ? env_.cfg.rnf_weights : env_.cfg.rni_weights;
  int total = 0;
  for (int op : ops) {
    auto it = w.find(op);
    total += it == w.end() ? 0 : it->second;
  }
  if (total == 0) return -1;
  int r = (int)rng_.below(total);
  for (int op : ops) {
    auto it = w.find(op);
    int k = it == w.end() ? 0 : it->second;
    if (r < k) return op;
    r -= k;
  }
  return -1;
}

static bool ack_optional(int op) {
  return op == REQ_READ_NO_SNP || op == REQ_READ_ONCE || is_write_unique(op);
}

static bool ack_required(int op) {
  return op == REQ_READ_CLEAN || op == REQ_READ_SHARED || op == REQ_READ_NOT_SHARED_DIRTY ||
         op == REQ_READ_UNIQUE || op == REQ_CLEAN_UNIQUE || op == REQ_MAKE_UNIQUE;
}

void Requester::random_request() {
  const auto& fp = footprint.empty() ? env_.cfg.footprint : footprint;
  if (fp.empty()) return;
  uint64_t line = fp[rng_.below((uint32_t)fp.size())];

  // With UDP on, come back to a partial dirty line of its own now and then
  if (caching && env_.cfg.allow_udp && rng_.one_in(4)) {
    for (auto& kv : cache_)
      if (kv.second.state == LS_UDP && !busy(kv.first)) {
        line = kv.first;
        break;
      }
  }
  if (busy(line)) return;

  if (!caching) {
    std::vector<int> ops = {REQ_READ_ONCE,        REQ_READ_NO_SNP,       REQ_WRITE_UNIQUE_FULL,
                            REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL,
                            REQ_CLEAN_SHARED,     REQ_CLEAN_INVALID,     REQ_MAKE_INVALID,
                            OP_ATOMIC,            REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH,
                            REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED};
    int op = pick_weighted(ops);
    if (op < 0) return;
    if (op == OP_ATOMIC) {
      random_atomic(line);
      return;
    }
    if (is_stash(op)) {
      issue_stash(op, line, -1, is_stash_write(op) && rng_.chance(0.5));
      return;
    }
    bool ack = ack_optional(op) ? rng_.chance(0.5) : false;
    issue(op, line, ack, qos_class);
    return;
  }

  LineState st = state_of(line);
  std::vector<int> ops;
  switch (st) {
    case LS_I:
      ops = {REQ_READ_SHARED,       REQ_READ_CLEAN,       REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE,
             REQ_MAKE_UNIQUE,       REQ_READ_ONCE,        REQ_READ_NO_SNP,           REQ_WRITE_UNIQUE_FULL,
             REQ_WRITE_UNIQUE_PTL,  REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL,     REQ_CLEAN_SHARED,
             REQ_CLEAN_INVALID,     REQ_MAKE_INVALID,      OP_EXCL_LOAD,              OP_ATOMIC,
             REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH, REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED};
      // Take UCE without data, so that partial stores lead to UDP
      if (env_.cfg.allow_udp && env_.cfg.allow_uce) ops.push_back(REQ_CLEAN_UNIQUE);
      break;
    case LS_SC:
      ops = {REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE, REQ_EVICT, OP_DROP, REQ_CLEAN_SHARED};
      break;
    case LS_SD:
      ops = {REQ_CLEAN_UNIQUE, REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL};
      break;
    case LS_UC:
      ops = {OP_STORE, REQ_EVICT, REQ_WRITE_EVICT_FULL, OP_DROP, REQ_CLEAN_SHARED};
      break;
    case LS_UCE:
      ops = {OP_STORE, REQ_EVICT, OP_DROP};
      break;
    case LS_UD:
      ops = {OP_STORE, REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL};
      break;
    case LS_UDP:
      ops = {OP_STORE, REQ_WRITE_BACK_PTL};
      break;
  }
  int op = pick_weighted(ops);
  if (op < 0) return;

  // Make room before a line is allocated
  if (st == LS_I && (allocating(op) || op == OP_EXCL_LOAD) &&
      (int)cache_.size() + pending_allocs() >= env_.cfg.cache_lines) {
    std::vector<uint64_t> victims;
    for (auto& kv : cache_)
      if (!busy(kv.first)) victims.push_back(kv.first);
    if (victims.empty()) return;
    uint64_t v = victims[rng_.below((uint32_t)victims.size())];
    LineState vs = cache_[v].state;
    if (vs == LS_UD || vs == LS_SD) {
      issue(REQ_WRITE_BACK_FULL, v, false, qos_class);
    } else if (vs == LS_UDP) {
      issue(REQ_WRITE_BACK_PTL, v, false, qos_class);
    } else if (vs == LS_UC && rng_.one_in(3)) {
      issue(REQ_WRITE_EVICT_FULL, v, false, qos_class);
    } else if (rng_.one_in(2)) {
      issue(REQ_EVICT, v, false, qos_class);
    } else {
      cache_.erase(v);
      op_count[OP_DROP]++;
    }
    return;
  }

  // Keep UDP lines partial for longer, so that snoops and write-backs find them
  if (op == OP_STORE) {
    bool partial_line = env_.cfg.allow_udp && (st == LS_UCE || st == LS_UDP);
    store(line, rng_.one_in(partial_line ? 8 : 3));
    return;
  }
  if (op == OP_EXCL_LOAD) {
    random_exclusive(line);
    return;
  }
  if (op == OP_ATOMIC) {
    random_atomic(line);
    return;
  }
  if (op == OP_DROP) {
    cache_.erase(line);
    op_count[OP_DROP]++;
    return;
  }
  if (is_stash(op)) {
    issue_stash(op, line, -1, is_stash_write(op) && rng_.chance(0.5));
    return;
  }
  bool ack = ack_required(op) ? true : ack_optional(op) ? rng_.chance(0.5) : false;
  issue(op, line, ack, qos_class);
}

void Requester::cycle() {
  // Deliver held responses
  while (!held_rsp_.empty() && held_rsp_.front().first <= env_.now) {
    RspFlit f = held_rsp_.front().second;
    held_rsp_.pop_front();
    take_rsp(f);
  }

  // Release delayed messages
  for (auto it = delayed_.begin(); it != delayed_.end();) {
    if (it->at <= env_.now) {
      if (it->mesh) {
        env_.mesh_send((Chan)it->chan, it->flit);
      } else {
        env_.send((Chan)it->chan, it->flit);
      }
      if (it->is_ack) {
        auto a = acks_in_flight.find(it->line);
        if (a != acks_in_flight.end() && --a->second == 0) acks_in_flight.erase(a);
      }
      it = delayed_.erase(it);
    } else {
      ++it;
    }
  }

  // Send write data whose delay has passed
  std::vector<int> ready;
  for (auto& kv : txns_)
    if (kv.second.dbid_seen && !kv.second.data_sent && kv.second.data_send_at <= env_.now) ready.push_back(kv.first);
  for (int id : ready) send_wdata(txns_[id]);
  dvm_cycle();

  if (!random_traffic) return;
  if (dvm.issue_prob > 0 && rng_.chance(dvm.issue_prob)) random_dvm();
  for (int k = 0; k < 2; k++)
    if (lp[k].store_due && !lp[k].busy && lp[k].due <= env_.now) exclusive_store(k);
  if (outstanding() >= (max_outstanding >= 0 ? max_outstanding : env_.cfg.max_outstanding)) return;
  if (env_.cfg.hold_while_retried) {
    for (int c = 0; c < 4; c++)
      if (!credit_wait_[c].empty()) return;
  }
  if (rng_.chance(env_.cfg.issue_prob)) random_request();
}

void Requester::send_wdata(Txn& t) {
  DatFlit d[2];
  uint8_t resp = RESP_I;
  uint64_t mask = ~0ull;
  LineData data;
  uint32_t poison = 0;
  int opcode = DAT_NON_COPY_BACK_WR_DATA;

  if (is_copy_back(t.op)) {
    opcode = DAT_COPY_BACK_WR_DATA;
    auto it = cache_.find(t.line);
    LineState st = it == cache_.end() ? LS_I : it->second.state;
    if (!caching) st = LS_UD;
    switch (st) {
      case LS_UD: resp = RESP_UD_PD; break;
      case LS_UDP: resp = RESP_UD_PD; break;
      case LS_SD: resp = RESP_SD_PD; break;
      case LS_UC: resp = RESP_UC; break;
      case LS_SC: resp = RESP_SC; break;
      default: resp = RESP_I; break;
    }
    if (st == LS_I || st == LS_UCE) {
      mask = 0;
      resp = RESP_I;
    } else if (st == LS_UDP) {
      mask = it->second.dirty_mask;
    }
    if (it != cache_.end()) {
      data = it->second.data;
      poison = it->second.poison & granules_touched(mask);
    }
    if (!caching)
      for (int i = 0; i < LINE_BYTES; i++) data.b[i] = (uint8_t)rng_.next();

    // State after the data leaves
    if (it != cache_.end()) {
      if (t.op == REQ_WRITE_CLEAN_FULL) {
        if (st == LS_UD) it->second.state = LS_UC;
        if (st == LS_SD) it->second.state = LS_SC;
      } else {
        cache_.erase(it);
      }
    }
  } else {
    data = t.wdata;
    mask = t.wmask;
    poison = t.wpoison & granules_touched(mask);
    if (!t.expect_error && !t.drop_data && !is_atomic(t.op)) env_.refm->write_unique_data(t.line, data, mask);
  }

  // An atomic answered with DBIDResp sends the one beat that holds its operand
  bool one_beat = is_atomic(t.op) && (!t.comp_seen || atomic_single_beat);
  int first = one_beat ? (int)(t.addr >> 5 & 1) : (int)rng_.below(2);
  for (int k = 0; k < (one_beat ? 1 : 2); k++) {
    int beat = k ^ first;
    DatFlit& f = d[k];
    f.tgt_id = t.data_tgt ? t.data_tgt : t.home;
    f.src_id = node_id;
    f.txn_id = t.data_txn;
    f.opcode = opcode;
    f.resp = resp;
    f.data_id = beat;
    f.poison = poison >> (4 * beat) & 0xf;
    f.be = (uint32_t)(mask >> (32 * beat));
    for (int i = 0; i < BEAT_BYTES; i++) f.data[i] = (f.be >> i & 1) ? data.b[32 * beat + i] : 0;
    if (t.dwt) {
      env_.mesh_send(CH_DAT, f.pack());
    } else {
      env_.send(CH_DAT, f.pack());
    }
  }
  t.data_sent = true;
  debug("RN%s%d wdata %s txn %02x to node %u txn %02x resp %s", caching ? "F" : "I", index, req_op_name(t.op), t.id,
        t.data_tgt, t.data_txn, resp_name(resp));

  // DWT writes and atomics wait for their completion
  if (t.dwt || (one_beat && !t.comp_seen)) return;
  if (t.exp_comp_ack) send_comp_ack(t);
  finish(t);
}

void Requester::on_rsp(const RspFlit& f) {
  if (rsp_take && rsp_take(f)) return;
  int hold = rsp_hold ? rsp_hold(f) : 0;
  if (hold > 0) {
    held_rsp_.push_back({env_.now + hold, f});
    return;
  }
  take_rsp(f);
}

void Requester::take_rsp(const RspFlit& f) {
  if (f.src_id != env_.cfg.slice_nid && !(f.src_id == env_.cfg.mem_nid && f.opcode == RSP_DBID_RESP)) {
    fail("RN %u: RSP %s from node %u, not the slice", node_id, rsp_op_name(f.opcode), f.src_id);
    return;
  }

  // DVM credits and the responses to DVMOps
  if (f.opcode == RSP_PCRD_GRANT && f.pcrd_type == PCRD_DVM) {
    env_.dvm->grant(node_id);
    if (dvm_wait_.empty()) {
      dvm_credits_++;
      return;
    }
    DvmTxn& t = dvm_txns_[dvm_wait_.front()];
    dvm_wait_.pop_front();
    t.waiting_credit = false;
    t.with_credit = true;
    t.pcrd_type = PCRD_DVM;
    send_dvm_req(t);
    return;
  }
  if (f.opcode != RSP_PCRD_GRANT && dvm_txns_.count((int)f.txn_id)) {
    dvm_rsp(dvm_txns_[(int)f.txn_id], f);
    return;
  }

  if (f.opcode == RSP_PCRD_GRANT) {
    env_.count_grant();
    int c = f.pcrd_type & 3;

    // Keep a grant that overtook its RetryAck, and use it when the RetryAck arrives
    if (credit_wait_[c].empty()) {
      credits_[c]++;
      early_grants++;
      return;
    }
    int id = credit_wait_[c].front();
    credit_wait_[c].pop_front();

    // An illegal DVMOp waits for a class credit like any other request
    auto dv = dvm_txns_.find(id);
    if (dv != dvm_txns_.end()) {
      dv->second.waiting_credit = false;
      dv->second.with_credit = true;
      dv->second.pcrd_type = c;
      send_dvm_req(dv->second);
      return;
    }
    Txn& t = txns_[id];

    // Count the grants since this request's own RetryAck, the answering one included
    uint64_t waited = env_.grants_total - t.retry_grant_mark;
    uint64_t bound = std::max((uint64_t)env_.cfg.grant_bound, t.retry_owed_ahead + 1);
    bool counted = env_.cfg.grant_check_from && t.retry_cycle >= env_.cfg.grant_check_from;
    if (counted) {
      env_.grant_waits++;
      if (waited > max_grant_wait) {
        max_grant_wait = waited;
        max_grant_wait_ahead = t.retry_owed_ahead;
      }
    }
    bool held = t.retry_owed_ahead <= env_.cfg.grant_check_owed_max;
    if (counted && held && env_.cfg.check_grant_bound && waited > bound) {
      if (!env_.grant_bound_misses)
        note("RN %u: retried txn %02x got its credit after %llu grants, %llu credits owed ahead at its RetryAck "
             "(bound %llu)", node_id, id, (unsigned long long)waited, (unsigned long long)t.retry_owed_ahead,
             (unsigned long long)bound);
      env_.grant_bound_misses++;
    }
    t.waiting_credit = false;
    t.with_credit = true;
    t.pcrd_type = c;
    send_req(t);
    return;
  }

  auto it = txns_.find(f.txn_id);
  if (f.opcode == RSP_COMP_ACK || f.opcode == RSP_SNP_RESP || f.opcode == RSP_READ_RECEIPT ||
      f.opcode == RSP_SNP_RESP_FWDED || it == txns_.end()) {
    fail("RN %u: unexpected RSP %s txn %02x", node_id, rsp_op_name(f.opcode), f.txn_id);
    return;
  }
  Txn& t = it->second;

  if (f.opcode == RSP_RETRY_ACK) {
    if (t.with_credit) {
      fail("RN %u: txn %02x (%s) sent with a P-credit got RetryAck", node_id, t.id, req_op_name(t.op));
      return;
    }
    if (t.waiting_credit || t.dbid_seen || t.rresp >= 0) {
      fail("RN %u: RetryAck for txn %02x that is not waiting for a response", node_id, t.id);
      return;
    }
    int cls = t.qos >> 2;
    if ((int)f.pcrd_type != cls) fail("RN %u: RetryAck pcrd_type %u, request class %d", node_id, f.pcrd_type, cls);
    retried++;
    t.retries++;
    env_.retry_acks++;
    t.waiting_credit = true;
    t.retry_cycle = env_.now;
    t.retry_grant_mark = env_.grants_total;
    t.retry_owed_ahead = env_.retry_acks > env_.grants_total + 1 ? env_.retry_acks - env_.grants_total - 1 : 0;
    credit_wait_[cls].push_back(t.id);
    uint64_t owed = 0;
    for (int c = 0; c < 4; c++) owed += credit_wait_[c].size();
    max_credits_owed = std::max(max_credits_owed, owed);
    env_.note_progress();
    if (credits_[cls] > 0) {
      credits_[cls]--;
      credit_wait_[cls].pop_back();
      t.waiting_credit = false;
      t.with_credit = true;
      t.pcrd_type = cls;
      send_req(t);
    }
    return;
  }

  bool from_mem = f.src_id == env_.cfg.mem_nid;

  // DWT: memory's DBIDResp, after which the data goes to memory and the slice sends Comp
  if (f.opcode == RSP_DBID_RESP && from_mem) {
    if (!is_write_unique(t.op) || is_stash_write(t.op) || t.dbid_seen || t.expect_error) {
      fail("RN %u: DBIDResp from memory for %s txn %02x", node_id, req_op_name(t.op), t.id);
      return;
    }
    if (f.resp_err != ERR_OK) fail("RN %u: memory DBIDResp with RespErr %u", node_id, f.resp_err);
    t.dwt = true;
    t.dbid_seen = true;
    t.dbid_at = env_.now;
    t.data_tgt = f.src_id;
    t.data_txn = (int)f.dbid;
    t.data_send_at = env_.now + rng_.below(env_.cfg.wdata_delay_max + 1);
    if (wdata_delay && wdata_delay(t) >= 0) t.data_send_at = env_.now + wdata_delay(t);
    env_.refm->close_overlays(t.line);
    if (t.excl) {
      bool pass = env_.refm->monitor_excl_store(index, t.lpid, t.line);
      if (!pass) fail("RN %u: exclusive %s txn %02x line %llx used DWT, but the monitor fails it", node_id,
                      req_op_name(t.op), t.id, (unsigned long long)t.line);
      excl_outcome(t, pass);
    } else {
      env_.refm->monitor_clear(t.line);
    }
    env_.note_progress();
    return;
  }
  if (f.src_id != env_.cfg.slice_nid) {
    fail("RN %u: RSP %s from node %u, not the slice", node_id, rsp_op_name(f.opcode), f.src_id);
    return;
  }

  // RespErr the completion must carry
  int want_err = t.expect_error ? ERR_NDERR : ERR_OK;
  bool excl_store = t.excl && (t.op == REQ_CLEAN_UNIQUE || t.op == REQ_WRITE_NO_SNP_FULL || t.op == REQ_WRITE_NO_SNP_PTL);
  bool excl_pass = false;
  if (excl_store && !t.expect_error) {
    if (f.opcode == RSP_COMP_DBID_RESP || (f.opcode == RSP_COMP && !t.dwt)) {
      excl_pass = env_.refm->monitor_excl_store(index, t.lpid, t.line);
      excl_outcome(t, excl_pass);
    } else {
      excl_pass = t.excl_result == 1;
    }
    want_err = excl_pass ? ERR_EXOK : ERR_OK;
  }
  if (is_atomic(t.op) && f.opcode == RSP_DBID_RESP) want_err = t.expect_error ? (int)f.resp_err : ERR_OK;
  if (t.op == REQ_ATOMIC_STORE && f.opcode == RSP_COMP && !t.expect_error && t.want_derr) want_err = ERR_DERR;
  if ((int)f.resp_err != want_err) {
    fail("RN %u: %s for %s%s txn %02x line %llx has RespErr %u, expected %d", node_id, rsp_op_name(f.opcode),
         t.excl ? "exclusive " : "", req_op_name(t.op), t.id, (unsigned long long)t.line, f.resp_err, want_err);
    return;
  }
  t.home = f.src_id;
  debug("RN%s%d %s txn %02x line %llx resp %s dbid %02x", caching ? "F" : "I", index, rsp_op_name(f.opcode), t.id,
        (unsigned long long)t.line, resp_name(f.resp), f.dbid);

  // Atomic: DBIDResp from the slice, then one beat of operand data
  if (f.opcode == RSP_DBID_RESP) {
    if (!is_atomic(t.op) || t.dbid_seen) {
      fail("RN %u: DBIDResp for %s txn %02x", node_id, req_op_name(t.op), t.id);
      return;
    }
    if (f.dbid >= TRK_ENTRIES) fail("RN %u: DBIDResp DBID %02x outside the tracker range", node_id, f.dbid);
    t.dbid_seen = true;
    t.dbid_at = env_.now;
    t.data_tgt = f.src_id;
    t.data_txn = (int)f.dbid;
    t.ack_dbid = (int)f.dbid;
    t.data_send_at = env_.now + rng_.below(env_.cfg.wdata_delay_max + 1);
    if (wdata_delay && wdata_delay(t) >= 0) t.data_send_at = env_.now + wdata_delay(t);
    env_.note_progress();
    return;
  }

  if (f.opcode == RSP_COMP_DBID_RESP) {
    if (!has_wdata(t.op) || t.dbid_seen) {
      fail("RN %u: CompDBIDResp for %s txn %02x", node_id, req_op_name(t.op), t.id);
      return;
    }
    if (is_atomic(t.op) && !t.expect_error) {
      fail("RN %u: CompDBIDResp for %s txn %02x, expected DBIDResp", node_id, req_op_name(t.op), t.id);
      return;
    }
    if (f.dbid >= TRK_ENTRIES) fail("RN %u: CompDBIDResp DBID %02x outside the tracker range", node_id, f.dbid);
    t.dbid_seen = true;
    t.comp_seen = true;
    t.dbid_at = env_.now;
    t.ack_dbid = f.dbid;
    t.data_tgt = f.src_id;
    t.data_txn = (int)f.dbid;
    t.data_send_at = env_.now + rng_.below(env_.cfg.wdata_delay_max + 1);
    if (wdata_delay && wdata_delay(t) >= 0) t.data_send_at = env_.now + wdata_delay(t);
    if (is_stash_write(t.op) && !t.expect_error) env_.refm->stash_dbid(node_id, t.id, (int)f.dbid);
    if (is_write_unique(t.op) && !t.expect_error) {
      env_.refm->close_overlays(t.line);
      if (excl_store) {
        t.drop_data = !excl_pass;
      } else {
        env_.refm->monitor_clear(t.line);
      }
    }
    env_.note_progress();
    return;
  }

  if (f.opcode == RSP_COMP && t.dwt) {
    // DWT: Comp from the slice after memory has the data
    if (t.comp_seen || !t.data_sent) {
      fail("RN %u: Comp for DWT %s txn %02x before its data was sent", node_id, req_op_name(t.op), t.id);
      return;
    }
    if (f.resp != RESP_I) fail("RN %u: Comp for DWT %s txn %02x has resp %s", node_id, req_op_name(t.op), t.id,
                               resp_name(f.resp));
    if (f.dbid >= TRK_ENTRIES) fail("RN %u: Comp DBID %02x outside the tracker range", node_id, f.dbid);
    t.comp_seen = true;
    t.comp_at = env_.now;
    t.ack_dbid = f.dbid;
    if (t.exp_comp_ack) send_comp_ack(t);
    finish(t);
    return;
  }

  if (f.opcode == RSP_COMP && is_atomic(t.op)) {
    if (t.op != REQ_ATOMIC_STORE && !t.expect_error) {
      fail("RN %u: Comp for %s txn %02x, expected CompData", node_id, req_op_name(t.op), t.id);
      return;
    }
    if (!t.data_sent) {
      fail("RN %u: Comp for %s txn %02x before its operand was sent", node_id, req_op_name(t.op), t.id);
      return;
    }
    if (f.resp != RESP_I) fail("RN %u: Comp for %s has resp %s", node_id, req_op_name(t.op), resp_name(f.resp));
    t.comp_seen = true;
    t.comp_at = env_.now;
    t.ack_dbid = f.dbid;
    if (!t.expect_error) complete_atomic(t);
    if (t.exp_comp_ack) send_comp_ack(t);
    finish(t);
    return;
  }

  if (f.opcode == RSP_COMP) {
    if (has_wdata(t.op) || is_read_op(t.op) || t.comp_seen) {
      fail("RN %u: Comp for %s txn %02x", node_id, req_op_name(t.op), t.id);
      return;
    }
    t.comp_seen = true;
    t.comp_at = env_.now;
    t.ack_dbid = f.dbid;
    if (f.dbid >= TRK_ENTRIES) fail("RN %u: Comp DBID %02x outside the tracker range", node_id, f.dbid);
    if (t.expect_error) {
      if (f.resp != RESP_I) fail("RN %u: error-flow Comp resp %s", node_id, resp_name(f.resp));
    } else if (excl_store && !excl_pass) {
      // A failed exclusive CleanUnique leaves the requester as it was
      if (f.resp != RESP_SC)
        fail("RN %u: failed exclusive CleanUnique txn %02x line %llx got Comp %s, expected SC", node_id, t.id,
             (unsigned long long)t.line, resp_name(f.resp));
    } else {
      env_.refm->check_comp(index, t, f.resp);
      if (t.op == REQ_CLEAN_UNIQUE || t.op == REQ_MAKE_UNIQUE) {
        if (!excl_store) env_.refm->monitor_clear(t.line);
      }

      // Clear the monitor for a StashOnceUnique with a valid target, whether or not the target pulls later
      if (t.op == REQ_STASH_ONCE_UNIQUE && env_.refm->stash_target_valid(node_id, t.stash_nid, t.stash_valid))
        env_.refm->monitor_clear(t.line);
      if (t.op == REQ_CLEAN_UNIQUE) {
        auto c = cache_.find(t.line);
        if (c != cache_.end() && c->second.state == LS_SC) {
          c->second.state = LS_UC;
        } else if (c != cache_.end() && c->second.state == LS_SD) {
          c->second.state = LS_UD;
        } else if (c == cache_.end() && env_.cfg.allow_uce) {
          CacheLine cl;
          cl.state = LS_UCE;
          cl.acquired = env_.now;
          cache_[t.line] = cl;
        }
      } else if (t.op == REQ_MAKE_UNIQUE) {
        CacheLine& cl = cache_[t.line];
        cl.state = LS_UC;
        cl.dirty_mask = 0;
        cl.acquired = env_.now;
        store(t.line, true);
      }
    }
    if (t.exp_comp_ack) send_comp_ack(t);
    finish(t);
    return;
  }

  fail("RN %u: unexpected RSP %s txn %02x", node_id, rsp_op_name(f.opcode), f.txn_id);
}

void Requester::on_dat(const DatFlit& f) {
  if (dat_seen) dat_seen(f);
  if (take_pull(f)) return;
  auto it = txns_.find(f.txn_id);
  bool takes_data = it != txns_.end() && (is_read_op(it->second.op) ||
                                          (is_atomic(it->second.op) && it->second.op != REQ_ATOMIC_STORE) ||
                                          (it->second.op == REQ_ATOMIC_STORE && it->second.expect_error));
  if (f.opcode != DAT_COMP_DATA || !takes_data) {
    fail("RN %u: unexpected DAT %s txn %02x from node %u", node_id, dat_op_name(f.opcode), f.txn_id, f.src_id);
    return;
  }
  Txn& t = it->second;
  if (t.waiting_credit) {
    fail("RN %u: CompData for txn %02x that was retried", node_id, t.id);
    return;
  }

  // CompData comes from the slice, from memory (DMT) or from the owner's cache (DCT)
  uint32_t slice = env_.cfg.slice_nid;
  bool from_mem = f.src_id == env_.cfg.mem_nid;
  Requester* peer = from_mem || f.src_id == slice ? nullptr : env_.requester_by_node(f.src_id);
  if (f.home_nid != slice)
    fail("RN %u: CompData src %u home %u, slice is %u", node_id, f.src_id, f.home_nid, slice);
  if (f.src_id != slice && !from_mem && !(peer && peer->caching && peer != this))
    fail("RN %u: CompData from node %u, which is neither the slice, memory nor another RN-F", node_id, f.src_id);
  if (t.beat_seen[0] || t.beat_seen[1]) {
    if (f.src_id != t.data_src)
      fail("RN %u: CompData beats of txn %02x from nodes %u and %u", node_id, t.id, t.data_src, f.src_id);
  }
  t.data_src = f.src_id;
  bool direct = f.src_id != slice;
  if (direct && (t.excl || is_atomic(t.op)))
    fail("RN %u: %s%s txn %02x line %llx served by a direct transfer from node %u", node_id, t.excl ? "exclusive " : "",
         req_op_name(t.op), t.id, (unsigned long long)t.line, f.src_id);
  if (direct && t.expect_error) fail("RN %u: error-flow %s txn %02x served by a direct transfer", node_id,
                                     req_op_name(t.op), t.id);
  if (from_mem && f.resp != RESP_UC) fail("RN %u: DMT CompData with resp %s, expected UC", node_id, resp_name(f.resp));
  if (is_atomic(t.op) && !t.data_sent) {
    fail("RN %u: CompData for %s txn %02x before its operand was sent", node_id, req_op_name(t.op), t.id);
    return;
  }

  if (t.beat_seen[f.data_id]) {
    fail("RN %u: CompData beat %u twice for txn %02x", node_id, f.data_id, t.id);
    return;
  }
  bool err_differs = (int)f.resp_err != t.rerr && !env_.cfg.accept_data_errors;
  if (t.rresp >= 0 && ((int)f.resp != t.rresp || (int)f.dbid != t.dbid || err_differs))
    fail("RN %u: CompData beats of txn %02x differ (resp %s/%s dbid %02x/%02x err %u/%d)", node_id, t.id,
         resp_name(f.resp), resp_name(t.rresp), f.dbid, t.dbid, f.resp_err, t.rerr);
  if (f.poison && (f.resp_err == ERR_OK || f.resp_err == ERR_EXOK))
    fail("RN %u: CompData beat with poison %x and RespErr %u", node_id, f.poison, f.resp_err);
  if (f.be != 0xffffffffu) fail("RN %u: CompData beat %u with byte enables %08x", node_id, f.data_id, f.be);
  if (!t.beat_seen[0] && !t.beat_seen[1]) t.first_data_at = env_.now;
  t.beat_seen[f.data_id] = true;
  t.rresp = f.resp;
  t.dbid = f.dbid;
  t.rerr = std::max(t.rerr, (int)f.resp_err);
  t.rerr_beat[f.data_id] = f.resp_err;
  t.rpoison |= f.poison << (4 * f.data_id);
  t.home = f.home_nid;
  std::memcpy(t.rdata.b + 32 * f.data_id, f.data, BEAT_BYTES);
  if (!(t.beat_seen[0] && t.beat_seen[1])) return;
  debug("RN%s%d CompData txn %02x line %llx resp %s dbid %02x err %d from %u", caching ? "F" : "I", index, t.id,
        (unsigned long long)t.line, resp_name(t.rresp), t.dbid, t.rerr, t.data_src);

  // Take NDERR from the slice as the error flow where either outcome is legal
  if (t.maybe_error && t.rerr == ERR_NDERR && !direct) t.expect_error = true;

  if (f.dbid >= TRK_ENTRIES) fail("RN %u: CompData DBID %02x outside the tracker range", node_id, f.dbid);
  t.ack_dbid = t.dbid;

  // Atomic: the old value in place
  if (is_atomic(t.op)) {
    if (t.expect_error) {
      LineData zero;
      if (t.rerr != ERR_NDERR || t.rresp != RESP_I || t.rdata != zero)
        fail("RN %u: CompData for malformed %s txn %02x: RespErr %d resp %s data %s", node_id, req_op_name(t.op),
             t.id, t.rerr, resp_name(t.rresp), hex_line(t.rdata).c_str());
    } else {
      complete_atomic(t);
    }
    if (t.exp_comp_ack) send_comp_ack(t);
    finish(t);
    return;
  }

  // A read that takes its data from memory takes resp UC as I
  if (from_mem && (t.op == REQ_READ_ONCE || t.op == REQ_READ_NO_SNP)) t.rresp = RESP_I;
  if (direct) env_.counters[from_mem ? "dmt_fills" : "dct_fills"]++;

  if (t.expect_error) {
    LineData zero;
    if (t.rerr != ERR_NDERR || t.rresp != RESP_I || t.rdata != zero)
      fail("RN %u: error-flow CompData for %s txn %02x: RespErr %d resp %s data %s", node_id, req_op_name(t.op),
           t.id, t.rerr, resp_name(t.rresp), hex_line(t.rdata).c_str());
  } else {
    // An exclusive load carries EXOK unless its data is bad
    bool bad = t.rpoison || t.rerr == ERR_DERR || t.rerr == ERR_NDERR;
    if (t.rerr == ERR_NDERR && !env_.cfg.accept_data_errors)
      fail("RN %u: %s%s txn %02x line %llx got RespErr NDERR", node_id, t.excl ? "exclusive " : "", req_op_name(t.op),
           t.id, (unsigned long long)t.line);
    else if (t.excl && !bad && (t.rerr_beat[0] != ERR_EXOK || t.rerr_beat[1] != ERR_EXOK))
      fail("RN %u: exclusive %s txn %02x line %llx got RespErr %d/%d, expected EXOK", node_id, req_op_name(t.op),
           t.id, (unsigned long long)t.line, t.rerr_beat[0], t.rerr_beat[1]);
    else if (t.excl && bad && (t.rerr_beat[0] == ERR_EXOK || t.rerr_beat[1] == ERR_EXOK))
      fail("RN %u: exclusive %s txn %02x line %llx has bad data and EXOK", node_id, req_op_name(t.op), t.id,
           (unsigned long long)t.line);
    else if (!t.excl && t.rerr != ERR_OK && !env_.cfg.accept_data_errors && !env_.refm->fenced(t.line))
      fail("RN %u: CompData for %s txn %02x line %llx has RespErr %d", node_id, req_op_name(t.op), t.id,
           (unsigned long long)t.line, t.rerr);
    else if (!t.excl && (t.rerr_beat[0] == ERR_EXOK || t.rerr_beat[1] == ERR_EXOK))
      fail("RN %u: %s txn %02x line %llx is not exclusive but got EXOK", node_id, req_op_name(t.op), t.id,
           (unsigned long long)t.line);
    if (env_.refm->fenced(t.line)) env_.refm->check_contained_read(index, caching, t, caching ? "RN-F" : "RN-I");
    env_.refm->check_read(index, t, caching ? "RN-F" : "RN-I");
    if (t.excl) {
      env_.refm->monitor_excl_read(index, t.lpid, t.line);
      Monitor& m = lp[t.lpid & 1];
      m.store_due = true;
      m.line = t.line;
      m.due = env_.now + rng_.range(1, 40);
    }
    if (t.op == REQ_READ_UNIQUE) env_.refm->monitor_clear(t.line);
    bool shared_read = t.op == REQ_READ_CLEAN || t.op == REQ_READ_SHARED || t.op == REQ_READ_NOT_SHARED_DIRTY;
    if (caching && shared_read && (t.rresp == RESP_UC || t.rresp == RESP_UD_PD))
      env_.refm->monitor_unique_grant(index, t.lpid, t.line);
    if (caching && t.op != REQ_READ_ONCE && t.op != REQ_READ_NO_SNP) {
      CacheLine& cl = cache_[t.line];
      cl.data = t.rdata;
      cl.poison = t.rpoison;
      cl.dirty_mask = 0;
      cl.acquired = env_.now;
      cl.dirtied = env_.now;
      switch (t.rresp) {
        case RESP_SC: cl.state = LS_SC; break;
        case RESP_UC: cl.state = LS_UC; break;
        case RESP_UD_PD: cl.state = LS_UD; break;
        case RESP_SD_PD: cl.state = LS_SD; break;
        default: cl.state = LS_SC; break;
      }
      if (direct) {
        direct_fills++;
        env_.refm->direct_fill(t.line, index);
      }
    }
  }
  if (env_.test()) env_.test()->read_done(env_, *this, t);
  if (t.exp_comp_ack) send_comp_ack(t);
  finish(t);
}

void Requester::on_snp(const SnpFlit& f) {
  if (f.opcode == SNP_DVM_OP) {
    dvm_snoop(f);
    return;
  }
  snoops++;
  if (!caching) {
    fail("RN-I %u received a snoop", node_id);
    return;
  }
  if (f.src_id != env_.cfg.slice_nid) fail("RN %u: snoop from node %u", node_id, f.src_id);
  bool stash_snoop = f.opcode == SNP_UNIQUE_STASH || f.opcode == SNP_STASH_UNIQUE || f.opcode == SNP_STASH_SHARED;
  if (stash_snoop) check_stash_snoop(f);
  if (snoop_override && snoop_override(f)) return;
  if (stash_snoop) {
    answer_stash(f);
    return;
  }
  if (f.opcode < SNP_ONCE || f.opcode > SNP_UNIQUE_FWD) {
    fail("RN %u: snoop opcode %s is not used in this build", node_id, snp_op_name(f.opcode));
    return;
  }
  if (f.do_not_go_to_sd) fail("RN %u: snoop with DoNotGoToSD set", node_id);
  uint64_t line = f.addr >> 3;

  // The line's previous transaction must have seen its CompAck
  if (acks_in_flight.count(line))
    fail("RN %u: %s txn %02x for line %llx arrived before this requester's CompAck for the line reached the slice",
         node_id, snp_op_name(f.opcode), f.txn_id, (unsigned long long)line);

  // Crossing coverage
  for (auto& kv : txns_) {
    const Txn& t = kv.second;
    if (t.line != line) continue;
    if (is_copy_back(t.op) && !t.data_sent) crossing_cb++;
    if (t.op == REQ_CLEAN_UNIQUE && !t.comp_seen) crossing_cu++;
  }
  if (is_fwd_snoop(f.opcode) && state_of(line) == LS_UDP) {
    // A partial dirty owner never forwards. It answers the snoop that the forwarding one extends.
    SnpFlit plain = f;
    plain.opcode = (uint32_t)plain_snoop(f.opcode);
    plain.fwd_nid = 0;
    plain.fwd_txn_id = 0;
    env_.counters["udp_fwd_declined"]++;
    answer_snoop(plain);
  } else if (is_fwd_snoop(f.opcode)) {
    answer_fwd(f);
  } else {
    answer_snoop(f);
  }
}

void Requester::answer_fwd(const SnpFlit& f) {
  uint64_t line = f.addr >> 3;
  Requester* target = env_.requester_by_node(f.fwd_nid);
  if (!target || target == this) {
    fail("RN %u: %s txn %02x forwards to node %u, which is not another requester", node_id, snp_op_name(f.opcode),
         f.txn_id, f.fwd_nid);
    return;
  }
  if (!f.ret_to_src) {
    // RetToSrc is not part of a forwarding snoop's answer table, so it is only noted
    debug("RN %u: %s without RetToSrc", node_id, snp_op_name(f.opcode));
  }

  // A clean owner may have dropped the line silently before the snoop arrives
  LineState st = state_of(line);
  if ((st == LS_UC || st == LS_SC) && rng_.chance(env_.cfg.fwd_drop_prob)) {
    cache_.erase(line);
    op_count[OP_DROP]++;
    st = LS_I;
  }
  auto answers = legal_fwd_answers(f.opcode, st);
  int pick = snoop_pick ? snoop_pick(f, answers) : -1;
  if (pick < 0 || pick >= (int)answers.size())
    pick = env_.cfg.snoop_keep ? 0 : (int)rng_.below((uint32_t)answers.size());
  SnpAnswer a = answers[pick];

  LineData data;
  uint32_t poison = 0;
  auto it = cache_.find(line);
  if (it != cache_.end()) {
    data = it->second.data;
    poison = it->second.poison;
    if (a.next == LS_I) {
      cache_.erase(it);
    } else {
      it->second.state = a.next;
    }
  }

  // Record the answer as the plain snoop's: dirty data passed, or a copy kept
  uint8_t rec = RESP_I;
  if (a.fwd && (a.fwd_state & RESP_PD)) rec = RESP_I_PD;
  if (a.fwd && !(a.fwd_state & RESP_PD) && (a.resp == RESP_SC || a.resp == RESP_SD)) rec = a.resp;
  env_.refm->snoop_answer(line, f.txn_id, plain_snoop(f.opcode), index, a.fwd, rec);
  debug("RNF%d %s txn %02x line %llx %s -> %s %s fwd %s to %u", index, snp_op_name(f.opcode), f.txn_id,
        (unsigned long long)line, state_name(st), a.fwd ? "SnpRespFwded" : "SnpResp", resp_name(a.resp),
        a.fwd ? resp_name(a.fwd_state) : "-", f.fwd_nid);

  uint64_t at = env_.now + rng_.below(env_.cfg.snoop_delay_max + 1);
  if (snoop_delay && snoop_delay(f) >= 0) at = env_.now + snoop_delay(f);
  if (snoop_answered) snoop_answered(f, a, at);
  RspFlit r;
  r.tgt_id = f.src_id;
  r.src_id = node_id;
  r.txn_id = f.txn_id;
  r.opcode = a.fwd ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
  r.resp = a.resp;
  r.fwd_state = a.fwd ? a.fwd_state : 0;
  if (a.fwd) {
    fwd_sent++;
    env_.counters["fwd_data"]++;
    for (int beat = 0; beat < 2; beat++) {
      DatFlit d;
      d.tgt_id = f.fwd_nid;
      d.src_id = node_id;
      d.txn_id = f.fwd_txn_id;
      d.home_nid = f.src_id;
      d.opcode = DAT_COMP_DATA;
      d.resp = a.fwd_state;
      d.resp_err = poison ? ERR_DERR : ERR_OK;
      d.dbid = f.txn_id;
      d.data_id = beat;
      d.poison = poison >> (4 * beat) & 0xf;
      d.be = 0xffffffffu;
      std::memcpy(d.data, data.b + 32 * beat, BEAT_BYTES);
      Delayed m{at, CH_DAT, d.pack(), line, false};
      m.mesh = true;
      delayed_.push_back(m);
    }
  }
  delayed_.push_back({at, CH_RSP, r.pack(), line, false});
}

void Requester::answer_snoop(const SnpFlit& f) {
  uint64_t line = f.addr >> 3;
  LineState st = state_of(line);
  auto answers = legal_snoop_answers(f.opcode, st, f.ret_to_src);
  if (answers.empty()) {
    fail("RN %u: no legal answer to %s in state %s", node_id, snp_op_name(f.opcode), state_name(st));
    return;
  }
  int pick = snoop_pick ? snoop_pick(f, answers) : -1;
  if (pick < 0 || pick >= (int)answers.size())
    pick = env_.cfg.snoop_keep ? 0 : (int)rng_.below((uint32_t)answers.size());
  SnpAnswer a = answers[pick];
  LineData data;
  uint64_t mask = ~0ull;
  uint32_t poison = 0;
  auto it = cache_.find(line);
  if (it != cache_.end()) {
    data = it->second.data;
    if (st == LS_UDP) mask = it->second.dirty_mask;
    poison = it->second.poison & granules_touched(mask);
    if (a.next == LS_I) {
      cache_.erase(it);
    } else {
      it->second.state = a.next;
    }
  }
  bool partial = a.data && st == LS_UDP;
  env_.refm->snoop_answer(line, f.txn_id, f.opcode, index, a.data, a.resp, partial ? mask : ~0ull, poison);
  if (partial) env_.counters["udp_snoop_data"]++;
  debug("RNF%d %s txn %02x line %llx %s -> %s %s", index, snp_op_name(f.opcode), f.txn_id, (unsigned long long)line,
        state_name(st), partial ? "SnpRespDataPtl" : a.data ? "SnpRespData" : "SnpResp", resp_name(a.resp));

  uint64_t at = env_.now + rng_.below(env_.cfg.snoop_delay_max + 1);
  if (snoop_delay && snoop_delay(f) >= 0) at = env_.now + snoop_delay(f);
  if (snoop_answered) snoop_answered(f, a, at);
  if (a.data) {
    int first = (int)rng_.below(2);
    for (int k = 0; k < 2; k++) {
      int beat = k ^ first;
      DatFlit d;
      d.tgt_id = f.src_id;
      d.src_id = node_id;
      d.txn_id = f.txn_id;
      d.opcode = st == LS_UDP ? DAT_SNP_RESP_DATA_PTL : DAT_SNP_RESP_DATA;
      d.resp = a.resp;
      d.data_id = beat;
      d.poison = poison >> (4 * beat) & 0xf;
      d.be = (uint32_t)(mask >> (32 * beat));
      for (int i = 0; i < BEAT_BYTES; i++) d.data[i] = (d.be >> i & 1) ? data.b[32 * beat + i] : 0;
      delayed_.push_back({at, CH_DAT, d.pack(), line, false});
    }
  } else {
    RspFlit r;
    r.tgt_id = f.src_id;
    r.src_id = node_id;
    r.txn_id = f.txn_id;
    r.opcode = RSP_SNP_RESP;
    r.resp = a.resp;
    delayed_.push_back({at, CH_RSP, r.pack(), line, false});
  }
}

// Fields of a stash snoop, and the request it serves
void Requester::check_stash_snoop(const SnpFlit& f) {
  stash_snoops++;
  env_.counters["stash_snoops"]++;
  if (acks_in_flight.count(f.addr >> 3))
    fail("RN %u: %s txn %02x for line %llx arrived before this requester's CompAck for the line reached the slice",
         node_id, snp_op_name(f.opcode), f.txn_id, (unsigned long long)(f.addr >> 3));
  if (f.txn_id >= TRK_ENTRIES)
    fail("RN %u: %s TxnID %02x is not a tracker entry", node_id, snp_op_name(f.opcode), f.txn_id);
  if (f.ret_to_src) fail("RN %u: %s txn %02x with RetToSrc set", node_id, snp_op_name(f.opcode), f.txn_id);
  if (f.do_not_go_to_sd) fail("RN %u: %s txn %02x with DoNotGoToSD set", node_id, snp_op_name(f.opcode), f.txn_id);
  if (f.tgt_id != node_id) fail("RN %u: %s txn %02x for node %u", node_id, snp_op_name(f.opcode), f.txn_id, f.tgt_id);
  if (pulls_.count((int)f.txn_id))
    fail("RN %u: %s txn %02x while a data pull under that TxnID waits for its CompData", node_id,
         snp_op_name(f.opcode), f.txn_id);
  env_.refm->stash_snoop(index, f);
}

// Stash snoop: a target that holds the line or has a request of its own to it refuses, any other may pull
void Requester::answer_stash(const SnpFlit& f) {
  uint64_t line = f.addr >> 3;
  LineState st = state_of(line);
  bool must_refuse = st != LS_I || busy(line);
  int choice = stash_choice ? stash_choice(f) : -1;
  bool pull = !must_refuse && (choice >= 0 ? choice == 1 : rng_.chance(env_.cfg.stash_accept_prob));
  uint8_t resp = st == LS_I ? RESP_I : st == LS_SC ? RESP_SC : st == LS_SD ? RESP_SD : RESP_UC;

  // Drop a UCE copy, which holds no data, and answer as a cache without the line
  if (st == LS_UCE) {
    resp = RESP_I;
    cache_.erase(line);
    op_count[OP_DROP]++;
  }
  if (pull) {
    Pull p;
    p.line = line;
    p.snp_op = (int)f.opcode;
    p.at = env_.now;
    pulls_[(int)f.txn_id] = p;
    pull_lines_.insert(line);
    stash_pulls++;
    env_.counters["stash_pulls"]++;
  } else {
    stash_refusals++;
    env_.counters["stash_refusals"]++;
  }
  debug("RNF%d %s txn %02x line %llx %s -> SnpResp %s pull %d", index, snp_op_name(f.opcode), f.txn_id,
        (unsigned long long)line, state_name(st), resp_name(resp), pull);

  uint64_t at = env_.now + rng_.below(env_.cfg.snoop_delay_max + 1);
  if (snoop_delay && snoop_delay(f) >= 0) at = env_.now + snoop_delay(f);
  if (snoop_answered) snoop_answered(f, SnpAnswer{false, resp, st == LS_UCE ? LS_I : st}, at);
  RspFlit r;
  r.tgt_id = f.src_id;
  r.src_id = node_id;
  r.txn_id = f.txn_id;
  r.opcode = RSP_SNP_RESP;
  r.resp = resp;
  r.data_pull = pull ? 1 : 0;
  delayed_.push_back({at, CH_RSP, r.pack(), line, false});
}

// CompData of a data pull carries the stash snoop's TxnID as TxnID and DBID. The requester's own CompData
// carries the DBID of its own tracker entry, which differs while the pull's entry is live.
bool Requester::take_pull(const DatFlit& f) {
  auto it = pulls_.find((int)f.txn_id);
  if (it == pulls_.end()) return false;
  if (txns_.count((int)f.txn_id) && f.dbid != f.txn_id) return false;
  Pull& p = it->second;
  uint32_t slice = env_.cfg.slice_nid;
  if (f.opcode != DAT_COMP_DATA || f.src_id != slice || f.home_nid != slice || f.dbid != f.txn_id) {
    fail("RN %u: data pull of line %llx (%s txn %02x) got %s from node %u home %u DBID %02x", node_id,
         (unsigned long long)p.line, snp_op_name(p.snp_op), f.txn_id, dat_op_name(f.opcode), f.src_id, f.home_nid,
         f.dbid);
    return true;
  }
  if (p.beat_seen[f.data_id]) {
    fail("RN %u: data pull txn %02x got beat %u twice", node_id, f.txn_id, f.data_id);
    return true;
  }
  if (p.resp >= 0 && (int)f.resp != p.resp)
    fail("RN %u: data pull txn %02x beats differ in resp (%s, %s)", node_id, f.txn_id, resp_name(p.resp),
         resp_name(f.resp));
  if (f.be != 0xffffffffu) fail("RN %u: data pull beat %u with byte enables %08x", node_id, f.data_id, f.be);
  if (f.poison && (f.resp_err == ERR_OK || f.resp_err == ERR_EXOK))
    fail("RN %u: data pull beat with poison %x and RespErr %u", node_id, f.poison, f.resp_err);
  if (f.resp_err != ERR_OK && !(env_.cfg.accept_data_errors && f.resp_err == ERR_DERR))
    fail("RN %u: data pull of line %llx txn %02x has RespErr %u", node_id, (unsigned long long)p.line, f.txn_id,
         f.resp_err);
  p.beat_seen[f.data_id] = true;
  p.resp = (int)f.resp;
  p.poison |= (uint8_t)(f.poison << (4 * f.data_id));
  std::memcpy(p.data.b + 32 * f.data_id, f.data, BEAT_BYTES);
  if (!(p.beat_seen[0] && p.beat_seen[1])) return true;

  // Install the line in the granted state, then acknowledge to the tracker entry
  uint64_t line = p.line;
  env_.refm->check_stash_fill(index, line, p.snp_op, p.resp, p.data, p.poison);
  CacheLine& cl = cache_[line];
  cl.data = p.data;
  cl.poison = p.poison;
  cl.dirty_mask = 0;
  cl.acquired = env_.now;
  cl.dirtied = env_.now;
  cl.state = p.resp == RESP_UD_PD ? LS_UD : p.resp == RESP_UC ? LS_UC : LS_SC;
  debug("RNF%d pulled line %llx txn %02x as %s", index, (unsigned long long)line, f.txn_id, resp_name(p.resp));
  if (on_pull) on_pull(line, p.resp, p.data);
  RspFlit r;
  r.tgt_id = slice;
  r.src_id = node_id;
  r.txn_id = f.dbid;
  r.opcode = RSP_COMP_ACK;
  uint64_t at = env_.now + rng_.below(env_.cfg.comp_ack_delay_max + 1);
  delayed_.push_back({at, CH_RSP, r.pack(), line, true});
  acks_in_flight[line]++;
  pull_lines_.erase(line);
  pulls_.erase(it);
  env_.note_progress();
  return true;
}

const char* dvm_type_name(int type) {
  static const char* n[] = {"TLBI", "BPI", "PICI", "VICI", "Sync", "reserved 5", "reserved 6", "reserved 7"};
  return n[type & 7];
}

bool Requester::dvm_may_send() const {
  if (!env_.cfg.dvm_en) return false;
  return caching || (env_.cfg.dvm_rnd_mask >> index & 1);
}

int Requester::dvm_unanswered() const {
  int n = 0;
  for (auto& rx : dvm_rx_)
    if (!rx.answered) n++;
  return n;
}

const DvmTxn* Requester::dvm_txn(int txn_id) const {
  auto it = dvm_txns_.find(txn_id);
  return it == dvm_txns_.end() ? nullptr : &it->second;
}

int Requester::issue_dvm(int type, uint64_t part1, uint64_t part2, uint8_t poison, bool hold_data,
                         bool exp_comp_ack) {
  int id = alloc_txn_id();
  if (id < 0) return -1;
  DvmTxn& t = dvm_txns_[id];
  t.id = id;
  t.type = type & 7;
  t.part1 = (part1 & DVM_PART_MASK & ~7ull) | (uint64_t)(type & 7);
  t.part2 = part2 & DVM_PART_MASK;
  t.qos = (uint32_t)((qos_class & 3) << 2 | (int)rng_.below(4));
  t.poison = poison;
  t.hold_data = hold_data;
  t.exp_comp_ack = exp_comp_ack;
  t.first_issue = env_.now;
  dvm_issued++;
  op_count[REQ_DVM_OP]++;
  env_.counters["dvm_issued"]++;
  send_dvm_req(t);
  return id;
}

void Requester::send_dvm_req(DvmTxn& t) {
  ReqFlit f;
  f.qos = t.qos;
  f.tgt_id = env_.cfg.slice_nid;
  f.src_id = node_id;
  f.txn_id = (uint32_t)t.id;
  f.opcode = REQ_DVM_OP;

  // Address bits 3:0, size and lpid are ignored by the slice, so they are random
  f.addr = t.part1 << 4 | rng_.below(16);
  f.size = rng_.below(8);
  f.lpid = rng_.below(32);
  f.allow_retry = t.with_credit ? 0 : 1;
  f.pcrd_type = t.with_credit ? (uint32_t)t.pcrd_type : 0;
  f.exp_comp_ack = t.exp_comp_ack ? 1 : 0;
  t.addr = f.addr;
  t.issue = env_.now;
  env_.dvm->sent(node_id, t);
  env_.send(CH_REQ, f.pack());
  debug("RN%s%d DVMOp %s txn %02x part1 %011llx credit %d", caching ? "F" : "I", index, dvm_type_name(t.type), t.id,
        (unsigned long long)t.part1, t.with_credit);
}

// One beat with part 2 in bits 43:0 of granule 0. The rest of the beat and the byte enables are not carried.
void Requester::send_dvm_beat(DvmTxn& t) {
  DatFlit d;
  d.tgt_id = t.home;
  d.src_id = node_id;
  d.txn_id = (uint32_t)t.dbid;
  d.opcode = DAT_NON_COPY_BACK_WR_DATA;
  d.data_id = 0;
  d.poison = t.poison & 0xf;
  d.be = rng_.chance(dvm.odd_enables) ? (uint32_t)rng_.next() : 0xffu;
  for (int i = 0; i < BEAT_BYTES; i++) d.data[i] = (uint8_t)rng_.next();
  uint64_t g0 = t.part2 | (rng_.next() << DVM_PART_BITS);
  std::memcpy(d.data, &g0, 8);
  env_.send(CH_DAT, d.pack());
  t.data_sent = true;
  debug("RN%s%d DVM beat txn %02x dbid %02x part2 %011llx", caching ? "F" : "I", index, t.id, t.dbid,
        (unsigned long long)t.part2);
}

void Requester::send_dvm_data(int txn_id) {
  auto it = dvm_txns_.find(txn_id);
  if (it == dvm_txns_.end() || !it->second.dbid_seen || it->second.data_sent) {
    fail("RN %u: no DVMOp txn %02x waiting to send its beat", node_id, txn_id);
    return;
  }
  send_dvm_beat(it->second);
}

void Requester::dvm_rsp(DvmTxn& t, const RspFlit& f) {
  if (f.opcode == RSP_RETRY_ACK) {
    if (t.with_credit && t.pcrd_type == (int)PCRD_DVM) {
      fail("RN %u: DVMOp txn %02x sent with a DVM credit got RetryAck", node_id, t.id);
      return;
    }
    if (t.waiting_credit || t.dbid_seen) {
      fail("RN %u: RetryAck for DVMOp txn %02x that is not waiting for a response", node_id, t.id);
      return;
    }
    env_.dvm->retry(node_id, t, f);
    t.retries++;
    t.waiting_credit = true;
    dvm_retried++;
    retried++;
    env_.note_progress();

    // Illegal DVMOps are retried with their class credit like other requests
    if (f.pcrd_type != PCRD_DVM) {
      int cls = (int)(f.pcrd_type & 3);
      credit_wait_[cls].push_back(t.id);
      if (credits_[cls] > 0) {
        credits_[cls]--;
        credit_wait_[cls].pop_back();
        t.waiting_credit = false;
        t.with_credit = true;
        t.pcrd_type = cls;
        send_dvm_req(t);
      }
      return;
    }
    if (dvm_credits_ > 0) {
      dvm_credits_--;
      t.waiting_credit = false;
      t.with_credit = true;
      t.pcrd_type = PCRD_DVM;
      send_dvm_req(t);
      return;
    }
    dvm_wait_.push_back(t.id);
    return;
  }

  if (f.src_id != env_.cfg.slice_nid) {
    fail("RN %u: RSP %s for DVMOp txn %02x from node %u", node_id, rsp_op_name(f.opcode), t.id, f.src_id);
    return;
  }

  if (f.opcode == RSP_DBID_RESP) {
    if (t.dbid_seen || t.waiting_credit) {
      fail("RN %u: DBIDResp for DVMOp txn %02x that is not waiting for one", node_id, t.id);
      return;
    }
    env_.dvm->dbid(node_id, t, f);
    t.dbid_seen = true;
    t.dbid = (int)f.dbid;
    t.dbid_at = env_.now;
    t.home = f.src_id;
    t.data_at = env_.now + rng_.below((uint32_t)dvm.data_delay_max + 1);
    env_.note_progress();
    return;
  }

  if (f.opcode == RSP_COMP) {
    if (!t.dbid_seen) {
      fail("RN %u: Comp for DVMOp txn %02x before its DBIDResp", node_id, t.id);
      return;
    }

    // The beat is owed once DBIDResp has come, even after the Comp
    if (!t.data_sent && !t.hold_data) send_dvm_beat(t);
    t.comp_seen = true;
    t.comp_err = (int)f.resp_err;
    t.comp_at = env_.now;
    env_.dvm->comp(node_id, t, f);
    dvm_completed++;
    completed++;
    env_.note_progress();
    debug("RN%s%d DVMOp %s txn %02x done, RespErr %u", caching ? "F" : "I", index, dvm_type_name(t.type), t.id,
          f.resp_err);
    DvmTxn done = t;
    dvm_txns_.erase(t.id);
    if (on_dvm_done) on_dvm_done(done);
    return;
  }
  fail("RN %u: unexpected RSP %s for DVMOp txn %02x", node_id, rsp_op_name(f.opcode), t.id);
}

// SnpDVMOp: part 1 then part 2 of each operation, and only to a participant that did not send it
void Requester::dvm_snoop(const SnpFlit& f) {
  const char* who = caching ? "RN-F" : "RN-I";
  if (f.src_id != env_.cfg.slice_nid || f.tgt_id != node_id) {
    fail("%s %d: SnpDVMOp txn %02x from node %u to node %u", who, index, f.txn_id, f.src_id, f.tgt_id);
    return;
  }
  if (!env_.dvm->participant(node_id)) {
    fail("%s %d (node %u) is not a DVM participant and received SnpDVMOp txn %02x", who, index, node_id, f.txn_id);
    return;
  }
  if (f.fwd_nid == node_id) {
    fail("%s %d received SnpDVMOp txn %02x of its own DVMOp", who, index, f.txn_id);
    return;
  }
  int part_no = (int)(f.addr & 1);
  uint64_t part = f.addr >> 1 & DVM_PART_MASK;
  DvmRx* open = nullptr;
  for (auto& rx : dvm_rx_)
    if (rx.txn == f.txn_id && rx.seen[0] && !rx.seen[1]) open = &rx;

  if (part_no == 0) {
    if (open) {
      fail("%s %d: part 1 of SnpDVMOp txn %02x twice, without part 2 between", who, index, f.txn_id);
      return;
    }
    DvmRx rx;
    rx.txn = f.txn_id;
    rx.requester = f.fwd_nid;
    rx.part[0] = part;
    rx.seen[0] = true;
    rx.index = dvm_rx_count_++;
    dvm_rx_.push_back(rx);
    return;
  }
  if (!open) {
    fail("%s %d: part 2 of SnpDVMOp txn %02x without its part 1", who, index, f.txn_id);
    return;
  }
  if (open->requester != f.fwd_nid) {
    fail("%s %d: SnpDVMOp txn %02x part 1 names requester %u and part 2 %u", who, index, f.txn_id, open->requester,
         f.fwd_nid);
    return;
  }
  open->part[1] = part;
  open->seen[1] = true;
  open->complete_at = env_.now;
  open->due = env_.now + (uint64_t)rng_.range(dvm.answer_min, std::max(dvm.answer_min, dvm.answer_max));
  dvm_received++;
  env_.counters["dvm_received"]++;
  if (on_dvm_op) on_dvm_op(*open);

  // A held Sync waits for the coherent requests outstanding now, including any the hook has just issued
  if (open->is_sync() && dvm.hold_sync)
    for (auto& kv : txns_) open->hold_for.push_back(kv.second.serial);
  debug("%s%d SnpDVMOp %s txn %02x from %u", who, index, dvm_type_name(dvm_type_of(open->part[0])), f.txn_id,
        f.fwd_nid);
}

bool Requester::sync_held(const DvmRx& rx) const {
  if (rx.hold_for.empty()) return false;
  for (auto& kv : txns_)
    for (uint64_t s : rx.hold_for)
      if (kv.second.serial == s) return true;
  return false;
}

void Requester::answer_dvm(DvmRx& rx) {
  RspFlit r;
  r.tgt_id = env_.cfg.slice_nid;
  r.src_id = node_id;
  r.txn_id = rx.txn;
  r.opcode = RSP_SNP_RESP;
  r.resp = RESP_I;
  r.resp_err = ERR_OK;
  DvmAnswerOverride& o = dvm_override;
  if (o.armed && (o.match < 0 || o.match == (int64_t)rx.index)) {
    o.armed = false;
    r.opcode = o.opcode;
    r.resp = o.resp;
    r.resp_err = o.resp_err;
    env_.counters["dvm_overrides"]++;
  }
  rx.answered = true;
  rx.answered_at = env_.now;
  dvm_answered++;
  if (r.opcode == 0) return;
  env_.send(CH_RSP, r.pack());
}

void Requester::dvm_cycle() {
  // Send beats whose delay has passed
  for (auto& kv : dvm_txns_) {
    DvmTxn& t = kv.second;
    if (t.dbid_seen && !t.data_sent && !t.hold_data && !t.comp_seen && t.data_at <= env_.now) send_dvm_beat(t);
  }

  // Answer in any order, except that a Sync waits for every earlier operation and, when held, for own requests
  bool earlier_open = false;
  for (auto& rx : dvm_rx_) {
    if (rx.answered) continue;
    bool ready = rx.seen[1] && !dvm.silent && rx.due <= env_.now;
    if (ready && rx.is_sync() && earlier_open) ready = false;
    if (ready && rx.is_sync() && sync_held(rx)) {
      ready = false;
      dvm_held++;
    }
    if (ready) {
      answer_dvm(rx);
    } else {
      earlier_open = true;
    }
  }
  while (!dvm_rx_.empty() && dvm_rx_.front().answered) dvm_rx_.pop_front();
}

// A random legal DVMOp. A Sync goes out only once every earlier DVMOp of this model has its DBIDResp, and
// nothing else is sent while it waits.
void Requester::random_dvm() {
  if (!dvm_may_send() || dvm_outstanding() >= dvm.max_outstanding) return;
  int type = DVM_SYNC;
  if (!dvm_sync_due_) {
    int weights[5] = {5, 1, 1, 1, dvm.sync_weight};
    int total = 0;
    for (int w : weights) total += w;
    int r = (int)rng_.below((uint32_t)total);
    type = 0;
    while (r >= weights[type]) r -= weights[type++];
  }
  if (type == DVM_SYNC) {
    dvm_sync_due_ = true;
    for (auto& kv : dvm_txns_)
      if (!kv.second.dbid_seen) return;
    dvm_sync_due_ = false;
  }
  issue_dvm(type, rng_.next(), rng_.next());
}

}  // namespace ehn
