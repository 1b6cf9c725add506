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

  if (st == LS_UDP) {
    if (op == SNP_MAKE_INVALID) {
      a.push_back(drop);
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

Requester::Requester(Env& env, int idx, bool is_caching, uint32_t nid, uint64_t seed)
    : index(idx), caching(is_caching), node_id(nid), env_(env), rng_(seed) {}

void Requester::reset() {
  txns_.clear();
  busy_lines_.clear();
  cache_.clear();
  delayed_.clear();
  held_rsp_.clear();
  acks_in_flight.clear();
  for (int c = 0; c < 4; c++) {
    credits_[c] = 0;
    pair_mark_[c] = 0;
    pair_cycle_[c] = 0;
    credit_wait_[c].clear();
  }
}

LineState Requester::state_of(uint64_t line) const {
  auto it = cache_.find(line);
  return it == cache_.end() ? LS_I : it->second.state;
}

int Requester::alloc_txn_id() {
  if (txns_.size() >= 256) return -1;
  for (int tries = 0; tries < 1024; tries++) {
    int id = (int)rng_.below(256);
    if (!txns_.count(id)) return id;
  }
  for (int id = 0; id < 256; id++)
    if (!txns_.count(id)) return id;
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
  t.state_at_issue = state_of(line);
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

  if (op == REQ_ATOMIC_STORE) {
    t.wmask = 0xff;
    for (int i = 0; i < 8; i++) t.wdata.b[i] = (uint8_t)rng_.next();
  }

  // Evict gives the line up at once
  if (op == REQ_EVICT && !expect_error) cache_.erase(line);

  send_req(t);
  return id;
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
  if (stash_nid >= 0) {
    f.stash_nid = (uint32_t)stash_nid;
    f.stash_nid_valid = 1;
    stash_nid = -1;
  }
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
  delayed_.push_back({at, CH_RSP, f.pack(), t.line, true});
  acks_in_flight[t.line]++;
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
  if (it == txns_.end() || it->second.data_sent || !is_write_unique(it->second.op)) {
    fail("RN %u: no write txn %02x waiting to send data", node_id, txn_id);
    return;
  }
  it->second.wdata = data;
  it->second.wmask = mask;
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
  if (busy(line)) return;

  if (!caching) {
    std::vector<int> ops = {REQ_READ_ONCE,        REQ_READ_NO_SNP,       REQ_WRITE_UNIQUE_FULL,
                            REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL,
                            REQ_CLEAN_SHARED,     REQ_CLEAN_INVALID,     REQ_MAKE_INVALID};
    int op = pick_weighted(ops);
    if (op < 0) return;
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
             REQ_CLEAN_INVALID,     REQ_MAKE_INVALID};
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
  if (st == LS_I && allocating(op) &&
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

  if (op == OP_STORE) {
    store(line, rng_.one_in(3));
    return;
  }
  if (op == OP_DROP) {
    cache_.erase(line);
    op_count[OP_DROP]++;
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
      env_.send((Chan)it->chan, it->flit);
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

  if (!random_traffic) return;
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
    if (!t.expect_error) env_.refm->write_unique_data(t.line, data, mask);
  }

  int first = (int)rng_.below(2);
  for (int k = 0; k < 2; k++) {
    int beat = k ^ first;
    DatFlit& f = d[k];
    f.tgt_id = t.home;
    f.src_id = node_id;
    f.txn_id = t.ack_dbid;
    f.opcode = opcode;
    f.resp = resp;
    f.data_id = beat;
    f.poison = poison >> (4 * beat) & 0xf;
    f.be = (uint32_t)(mask >> (32 * beat));
    for (int i = 0; i < BEAT_BYTES; i++) f.data[i] = (f.be >> i & 1) ? data.b[32 * beat + i] : 0;
    env_.send(CH_DAT, f.pack());
  }
  t.data_sent = true;
  debug("RN%s%d wdata %s txn %02x dbid %02x resp %s", caching ? "F" : "I", index, req_op_name(t.op), t.id,
        t.ack_dbid, resp_name(resp));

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
  if (f.src_id != env_.cfg.slice_nid) {
    fail("RN %u: RSP %s from node %u, not the slice", node_id, rsp_op_name(f.opcode), f.src_id);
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
    Txn& t = txns_[id];
    uint64_t waited = env_.grants_total - pair_mark_[c];
    bool counted = env_.cfg.grant_check_from && pair_cycle_[c] >= env_.cfg.grant_check_from;
    if (!credit_wait_[c].empty()) {
      pair_mark_[c] = env_.grants_total;
      pair_cycle_[c] = env_.now;
    }
    if (counted && waited > max_grant_wait) max_grant_wait = waited;
    if (counted && env_.cfg.check_grant_bound && waited > (uint64_t)env_.cfg.grant_bound)
      fail("RN %u: retried txn %02x got its credit after %llu grants (bound %d)", node_id, id,
           (unsigned long long)waited, env_.cfg.grant_bound);
    t.waiting_credit = false;
    t.with_credit = true;
    t.pcrd_type = c;
    send_req(t);
    return;
  }

  auto it = txns_.find(f.txn_id);
  if (f.opcode == RSP_COMP_ACK || f.opcode == RSP_SNP_RESP || f.opcode == RSP_READ_RECEIPT ||
      f.opcode == RSP_SNP_RESP_FWDED || f.opcode == RSP_DBID_RESP || it == txns_.end()) {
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
    if (credit_wait_[cls].empty()) {
      pair_mark_[cls] = env_.grants_total;
      pair_cycle_[cls] = env_.now;
    }
    credit_wait_[cls].push_back(t.id);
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

  int want_err = t.expect_error ? ERR_NDERR : ERR_OK;
  if ((int)f.resp_err != want_err) {
    fail("RN %u: %s for %s txn %02x line %llx has RespErr %u, expected %d", node_id, rsp_op_name(f.opcode),
         req_op_name(t.op), t.id, (unsigned long long)t.line, f.resp_err, want_err);
    return;
  }
  t.home = f.src_id;
  debug("RN%s%d %s txn %02x line %llx resp %s dbid %02x", caching ? "F" : "I", index, rsp_op_name(f.opcode), t.id,
        (unsigned long long)t.line, resp_name(f.resp), f.dbid);

  if (f.opcode == RSP_COMP_DBID_RESP) {
    if (!has_wdata(t.op) || t.dbid_seen) {
      fail("RN %u: CompDBIDResp for %s txn %02x", node_id, req_op_name(t.op), t.id);
      return;
    }
    if (f.dbid >= TRK_ENTRIES) fail("RN %u: CompDBIDResp DBID %02x outside the tracker range", node_id, f.dbid);
    t.dbid_seen = true;
    t.comp_seen = true;
    t.ack_dbid = f.dbid;
    t.data_send_at = env_.now + rng_.below(env_.cfg.wdata_delay_max + 1);
    if (wdata_delay && wdata_delay(t) >= 0) t.data_send_at = env_.now + wdata_delay(t);
    if (is_write_unique(t.op) && !t.expect_error) env_.refm->close_overlays(t.line);
    env_.note_progress();
    return;
  }

  if (f.opcode == RSP_COMP) {
    if (has_wdata(t.op) || is_read_op(t.op) || t.comp_seen) {
      fail("RN %u: Comp for %s txn %02x", node_id, req_op_name(t.op), t.id);
      return;
    }
    t.comp_seen = true;
    t.ack_dbid = f.dbid;
    if (f.dbid >= TRK_ENTRIES) fail("RN %u: Comp DBID %02x outside the tracker range", node_id, f.dbid);
    if (t.expect_error) {
      if (f.resp != RESP_I) fail("RN %u: error-flow Comp resp %s", node_id, resp_name(f.resp));
    } else {
      env_.refm->check_comp(index, t, f.resp);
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
  auto it = txns_.find(f.txn_id);
  if (f.opcode != DAT_COMP_DATA || it == txns_.end() || !is_read_op(it->second.op)) {
    fail("RN %u: unexpected DAT %s txn %02x", node_id, dat_op_name(f.opcode), f.txn_id);
    return;
  }
  Txn& t = it->second;
  if (t.waiting_credit) {
    fail("RN %u: CompData for txn %02x that was retried", node_id, t.id);
    return;
  }
  if (f.src_id != env_.cfg.slice_nid || f.home_nid != env_.cfg.slice_nid)
    fail("RN %u: CompData src %u home %u, slice is %u", node_id, f.src_id, f.home_nid, env_.cfg.slice_nid);
  if (t.beat_seen[f.data_id]) {
    fail("RN %u: CompData beat %u twice for txn %02x", node_id, f.data_id, t.id);
    return;
  }
  bool err_differs = (int)f.resp_err != t.rerr && !env_.cfg.accept_data_errors;
  if (t.rresp >= 0 && ((int)f.resp != t.rresp || (int)f.dbid != t.dbid || err_differs))
    fail("RN %u: CompData beats of txn %02x differ (resp %s/%s dbid %02x/%02x err %u/%d)", node_id, t.id,
         resp_name(f.resp), resp_name(t.rresp), f.dbid, t.dbid, f.resp_err, t.rerr);
  if (f.poison && f.resp_err == ERR_OK)
    fail("RN %u: CompData beat with poison %x and RespErr OK", node_id, f.poison);
  if (f.be != 0xffffffffu) fail("RN %u: CompData beat %u with byte enables %08x", node_id, f.data_id, f.be);
  if (!t.beat_seen[0] && !t.beat_seen[1]) t.first_data_at = env_.now;
  t.beat_seen[f.data_id] = true;
  t.rresp = f.resp;
  t.dbid = f.dbid;
  t.rerr = std::max(t.rerr, (int)f.resp_err);
  t.rerr_beat[f.data_id] = f.resp_err;
  t.rpoison |= f.poison << (4 * f.data_id);
  t.home = f.src_id;
  std::memcpy(t.rdata.b + 32 * f.data_id, f.data, BEAT_BYTES);
  if (!(t.beat_seen[0] && t.beat_seen[1])) return;
  debug("RN%s%d CompData txn %02x line %llx resp %s dbid %02x err %d", caching ? "F" : "I", index, t.id,
        (unsigned long long)t.line, resp_name(t.rresp), t.dbid, t.rerr);

  if (f.dbid >= TRK_ENTRIES) fail("RN %u: CompData DBID %02x outside the tracker range", node_id, f.dbid);
  t.ack_dbid = t.dbid;
  if (t.expect_error) {
    LineData zero;
    if (t.rerr != ERR_NDERR || t.rresp != RESP_I || t.rdata != zero)
      fail("RN %u: error-flow CompData for %s txn %02x: RespErr %d resp %s data %s", node_id, req_op_name(t.op),
           t.id, t.rerr, resp_name(t.rresp), hex_line(t.rdata).c_str());
  } else {
    if (t.rerr != ERR_OK && !env_.cfg.accept_data_errors) {
      fail("RN %u: CompData for %s txn %02x line %llx has RespErr %d", node_id, req_op_name(t.op), t.id,
           (unsigned long long)t.line, t.rerr);
    }
    env_.refm->check_read(index, t, caching ? "RN-F" : "RN-I");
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
    }
  }
  if (env_.test()) env_.test()->read_done(env_, *this, t);
  if (t.exp_comp_ack) send_comp_ack(t);
  finish(t);
}

void Requester::on_snp(const SnpFlit& f) {
  snoops++;
  if (!caching) {
    fail("RN-I %u received a snoop", node_id);
    return;
  }
  if (f.src_id != env_.cfg.slice_nid) fail("RN %u: snoop from node %u", node_id, f.src_id);
  if (snoop_override && snoop_override(f)) return;
  if (f.opcode < SNP_ONCE || f.opcode > SNP_MAKE_INVALID) {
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
  answer_snoop(f);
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
  env_.refm->snoop_answer(line, f.txn_id, f.opcode, index, a.data, a.resp);
  debug("RNF%d %s txn %02x line %llx %s -> %s %s", index, snp_op_name(f.opcode), f.txn_id, (unsigned long long)line,
        state_name(st), a.data ? "SnpRespData" : "SnpResp", resp_name(a.resp));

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

}  // namespace ehn
