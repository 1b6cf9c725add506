// Transaction-level reference model and scoreboard

#include "ehn_tb_env.h"

namespace ehn {

RefModel::RefModel(Env& env) : env_(env) {
  for (auto& s : slots_) s = -1;
}

void RefModel::reset_from_memory() {
  lines_.clear();
  direct_fills_.clear();
  stash_waiting.clear();
  for (auto& s : slots_) s = -1;
}

RefModel::LineRef& RefModel::ref(uint64_t line) {
  auto it = lines_.find(line);
  if (it == lines_.end()) {
    LineRef r;
    r.base = env_.mem->line(line);
    r.history.push_back({env_.now, r.base, 0});
    it = lines_.emplace(line, r).first;
  }
  return it->second;
}

std::vector<uint64_t> RefModel::lines() const {
  std::vector<uint64_t> v;
  for (auto& kv : lines_) v.push_back(kv.first);
  return v;
}

LineData RefModel::current(uint64_t line) {
  LineRef& r = ref(line);
  LineData d = r.base;
  for (auto& o : r.overlays)
    for (int i = 0; i < LINE_BYTES; i++)
      if (o.mask >> i & 1) d.b[i] = o.data.b[i];
  return d;
}

void RefModel::snapshot(uint64_t line) {
  LineRef& r = ref(line);
  uint64_t unknown = r.unknown;
  for (auto& o : r.overlays) unknown &= ~o.mask;
  r.history.push_back({env_.now, current(line), unknown});
  while (r.history.size() > 2048) r.history.pop_front();
}

void RefModel::store(int rn, uint64_t line, const LineData& data, uint64_t mask) {
  LineRef& r = ref(line);
  for (int i = 0; i < LINE_BYTES; i++)
    if (mask >> i & 1) r.base.b[i] = data.b[i];
  r.unknown &= ~mask;
  snapshot(line);
  (void)rn;
}

void RefModel::write_unique_data(uint64_t line, const LineData& data, uint64_t mask) {
  ref(line).overlays.push_back({data, mask});
  snapshot(line);
}

void RefModel::close_overlays(uint64_t line) {
  LineRef& r = ref(line);
  if (r.overlays.empty()) return;
  for (auto& o : r.overlays) {
    for (int i = 0; i < LINE_BYTES; i++)
      if (o.mask >> i & 1) r.base.b[i] = o.data.b[i];
    r.unknown &= ~o.mask;
  }
  r.overlays.clear();
}

void RefModel::make_invalid_done(uint64_t line) {
  close_overlays(line);
  ref(line).unknown = ~0ull;
  snapshot(line);
}

void RefModel::snoop_answer(uint64_t line, uint32_t txn, int op, int rn, bool data, uint8_t resp, uint64_t mask,
                            uint8_t poison) {
  LineRef& r = ref(line);
  r.snoops.push_back({env_.now, txn, op, rn, data, resp, data ? mask : 0, poison});
  if (r.snoops.size() > 256) r.snoops.erase(r.snoops.begin());
}

uint8_t RefModel::completed_poison(uint64_t snoop_mask, uint8_t snoop_poison, uint8_t home_poison) {
  uint8_t p = 0;
  for (int g = 0; g < 8; g++) {
    uint64_t bytes = snoop_mask >> (8 * g) & 0xff;
    bool from_snoop = bytes != 0 && (snoop_poison >> g & 1);
    bool from_home = bytes != 0xff && (home_poison >> g & 1);
    if (from_snoop || from_home) p |= (uint8_t)(1u << g);
  }
  return p;
}

int RefModel::worse_err(int a, int b) {
  auto rank = [](int e) { return e == ERR_NDERR ? 3 : e == ERR_DERR ? 2 : 0; };
  return rank(a) >= rank(b) ? a : b;
}

RefModel::PartialFill RefModel::partial_fill(uint64_t line, uint64_t snoop_mask, uint8_t snoop_poison, int snoop_err,
                                             uint8_t home_poison, int home_err) {
  return partial_fill(line, snoop_mask, snoop_poison, snoop_err, home_poison, home_err, home_err);
}

// A home beat adds its error only when it supplies bytes, that is when the snoop data does not enable all of it
RefModel::PartialFill RefModel::partial_fill(uint64_t line, uint64_t snoop_mask, uint8_t snoop_poison, int snoop_err,
                                             uint8_t home_poison, int home_err_beat0, int home_err_beat1) {
  PartialFill f;
  close_overlays(line);
  f.data = ref(line).base;
  f.poison = completed_poison(snoop_mask, snoop_poison, home_poison);
  f.resp_err = snoop_err;
  const int home_err[2] = {home_err_beat0, home_err_beat1};
  for (int b = 0; b < 2; b++)
    if ((snoop_mask >> (32 * b) & 0xffffffffull) != 0xffffffffull) f.resp_err = worse_err(f.resp_err, home_err[b]);
  return f;
}

static bool equal_known(const LineData& a, const LineData& b, uint64_t unknown, int* first_diff) {
  for (int i = 0; i < LINE_BYTES; i++) {
    if (unknown >> i & 1) continue;
    if (a.b[i] != b.b[i]) {
      if (first_diff) *first_diff = i;
      return false;
    }
  }
  return true;
}

// Atomic operand placement. The changed bytes sit at the address, naturally aligned, and a compare sends its
// swap value in the other half of the window aligned to the whole size.
AtomicShape atomic_shape(int op, int size, int offset) {
  AtomicShape s;
  if (op == REQ_ATOMIC_COMPARE) {
    if (size < 1 || size > 4) return s;
    s.sent = 1 << size;
    s.bytes = s.sent >> 1;
  } else if (op == REQ_ATOMIC_STORE || op == REQ_ATOMIC_LOAD || op == REQ_ATOMIC_SWAP) {
    if (size > 3) return s;
    s.bytes = 1 << size;
    s.sent = s.bytes;
  } else {
    return s;
  }
  if (offset < 0 || offset >= LINE_BYTES || offset % s.bytes) return s;
  s.target = offset;
  s.base = offset & ~(s.sent - 1);
  s.swap_at = s.base == offset ? offset + s.bytes : s.base;
  s.legal = true;
  return s;
}

// Little-endian value of n bytes (n up to 8)
static uint64_t le_value(const uint8_t* p, int n) {
  uint64_t v = 0;
  for (int i = n - 1; i >= 0; i--) v = v << 8 | p[i];
  return v;
}

static int64_t sign_extend(uint64_t v, int n) {
  if (n == 8) return (int64_t)v;
  uint64_t sign = 1ull << (8 * n - 1);
  return (int64_t)((v ^ sign) - sign);
}

bool atomic_apply(int op, int atomic_op, int size, int offset, const LineData& operand, LineData& line,
                  LineData& ret) {
  AtomicShape s = atomic_shape(op, size, offset);
  ret = LineData();
  if (!s.legal) return false;
  int n = s.bytes;
  const uint8_t* old_p = line.b + s.target;
  std::memcpy(ret.b + s.target, old_p, n);

  // Compare byte by byte, so that 8-byte halves need no wider arithmetic
  if (op == REQ_ATOMIC_COMPARE) {
    if (std::memcmp(old_p, operand.b + s.target, n) == 0) std::memcpy(line.b + s.target, operand.b + s.swap_at, n);
    return true;
  }
  if (op == REQ_ATOMIC_SWAP) {
    std::memcpy(line.b + s.target, operand.b + s.target, n);
    return true;
  }

  uint64_t mask = n == 8 ? ~0ull : (1ull << (8 * n)) - 1;
  uint64_t a = le_value(old_p, n), b = le_value(operand.b + s.target, n), r = 0;
  switch (atomic_op) {
    case ATOMIC_ADD: r = a + b; break;
    case ATOMIC_CLR: r = a & ~b; break;
    case ATOMIC_EOR: r = a ^ b; break;
    case ATOMIC_SET: r = a | b; break;
    case ATOMIC_SMAX: r = sign_extend(a, n) >= sign_extend(b, n) ? a : b; break;
    case ATOMIC_SMIN: r = sign_extend(a, n) <= sign_extend(b, n) ? a : b; break;
    case ATOMIC_UMAX: r = a >= b ? a : b; break;
    default: r = a <= b ? a : b; break;
  }
  r &= mask;
  for (int i = 0; i < n; i++) line.b[s.target + i] = (uint8_t)(r >> (8 * i));
  return true;
}

void RefModel::direct_fill(uint64_t line, int rn) { direct_fills_[{line, rn}] = env_.now; }

bool RefModel::stash_target_valid(uint32_t src, uint32_t stash_nid, bool stash_valid) const {
  const Config& c = env_.cfg;
  if (!stash_valid || stash_nid == src) return false;
  if (stash_nid < c.rnf_base || stash_nid >= c.rnf_base + NUM_RNF) return false;
  return c.stash_en >> (stash_nid - c.rnf_base) & 1;
}

void RefModel::stash_request(uint32_t src, int txn, int op, uint64_t line, uint32_t stash_nid, bool stash_valid) {
  stash_requests++;
  if (!stash_target_valid(src, stash_nid, stash_valid)) return;
  stash_valid_requests++;
  stash_waiting.push_back({src, txn, op, line, stash_nid, env_.now, -1});
}

void RefModel::stash_dbid(uint32_t src, int txn, int dbid) {
  for (auto& s : stash_waiting)
    if (s.src == src && s.txn == txn && s.dbid < 0) {
      s.dbid = dbid;
      return;
    }
}

static int stash_snoop_of(int op) {
  if (is_stash_write(op)) return SNP_UNIQUE_STASH;
  return op == REQ_STASH_ONCE_UNIQUE ? SNP_STASH_UNIQUE : SNP_STASH_SHARED;
}

const RefModel::StashReq* RefModel::stash_snoop(int rn, const SnpFlit& f) {
  stash_snoops++;
  uint64_t line = f.addr >> 3;
  uint32_t nid = env_.rnf[rn]->node_id;
  // A stash write is found by its DBID, because several may name one target for one line
  auto it = stash_waiting.begin();
  while (it != stash_waiting.end() &&
         !(it->line == line && it->target == nid && stash_snoop_of(it->op) == (int)f.opcode &&
           (!is_stash_write(it->op) || it->dbid == (int)f.txn_id)))
    ++it;
  if (it == stash_waiting.end()) {
    fail("RN-F %d got %s txn %02x for line %llx, but no stash request with a valid target asks for it", rn,
         snp_op_name(f.opcode), f.txn_id, (unsigned long long)line);
    return nullptr;
  }
  stash_last = *it;
  stash_waiting.erase(it);

  // Drop the stash's own snoop answers, so that a later read whose entry has the same ID does not take them
  ref(line).snoops.clear();

  // A stash write offers the line only once its data has reached the slice
  Requester* src = env_.requester_by_node(stash_last.src);
  const Txn* t = src ? src->txn(stash_last.txn) : nullptr;
  if (t && t->op == stash_last.op && t->line == line && is_stash_write(t->op) && !t->data_sent)
    fail("RN-F %d got %s for line %llx before the write data of node %u txn %02x was sent", rn,
         snp_op_name(f.opcode), (unsigned long long)line, stash_last.src, stash_last.txn);

  // The other caches have been snooped first: none keeps a unique copy, and for the unique stashes none
  // keeps any copy
  for (auto& other : env_.rnf) {
    if (other->index == rn) continue;
    LineState s = other->state_of(line);
    bool bad = f.opcode == SNP_STASH_SHARED ? is_unique(s) : s != LS_I;
    if (bad)
      fail("RN-F %d got %s for line %llx while RN-F %d still holds it in %s", rn, snp_op_name(f.opcode),
           (unsigned long long)line, other->index, state_name(s));
  }
  if (f.opcode == SNP_UNIQUE_STASH && env_.rnf[rn]->state_of(line) != LS_I)
    fail("RN-F %d got SnpUniqueStash for line %llx while it still holds the line in %s", rn,
         (unsigned long long)line, state_name(env_.rnf[rn]->state_of(line)));
  return &stash_last;
}

void RefModel::check_stash_fill(int rn, uint64_t line, int snp_op, int resp, const LineData& data, uint8_t poison) {
  LineRef& r = ref(line);
  stash_fills++;
  bool legal = snp_op == SNP_UNIQUE_STASH   ? resp == RESP_UD_PD
               : snp_op == SNP_STASH_UNIQUE ? resp == RESP_UC
                                            : resp == RESP_SC || resp == RESP_UC;
  if (!legal)
    fail("RN-F %d: data pull after %s for line %llx granted %s", rn, snp_op_name(snp_op), (unsigned long long)line,
         resp_name(resp));
  if (resp == RESP_UC || resp == RESP_UD_PD) {
    // A unique grant lets the target write without a request, so it empties every monitor slot of the line
    monitor_clear(line);
    for (auto& other : env_.rnf) {
      if (other->index == rn) continue;
      LineState s = other->state_of(line);
      if (s != LS_I)
        fail("RN-F %d: data pull of line %llx granted %s while RN-F %d holds it in %s", rn, (unsigned long long)line,
             resp_name(resp), other->index, state_name(s));
    }
  }

  // The pulled line is the latest value
  close_overlays(line);
  uint64_t poisoned = granule_bytes(poison);
  int diff = -1;
  if (!equal_known(r.base, data, r.unknown | poisoned, &diff)) {
    fail("RN-F %d: data pull of line %llx (%s) is stale: byte %d is %02x, latest %02x\n  got    %s\n  latest %s", rn,
         (unsigned long long)line, resp_name(resp), diff, data.b[diff], r.base.b[diff], hex_line(data).c_str(),
         hex_line(r.base).c_str());
  }
  if (r.unknown & ~poisoned) {
    for (int i = 0; i < LINE_BYTES; i++)
      if ((r.unknown & ~poisoned) >> i & 1) r.base.b[i] = data.b[i];
    r.unknown &= poisoned;
    snapshot(line);
  }
  grants++;
}

bool RefModel::stash_pending(uint64_t line) const {
  for (auto& s : stash_waiting)
    if (s.line == line) return true;
  return false;
}

void RefModel::stash_final_check() {
  for (auto& s : stash_waiting) {
    fail("%s from node %u txn %02x for line %llx names a valid target (node %u) but no stash snoop reached it",
         req_op_name(s.op), s.src, s.txn, (unsigned long long)s.line, s.target);
    return;
  }
}

void RefModel::monitor_excl_read(int rn, int lpid, uint64_t line) {
  monitor_ops++;
  slots_[(rn & 31) << 1 | (lpid & 1)] = (int64_t)line;
}

bool RefModel::monitor_excl_store(int rn, int lpid, uint64_t line) {
  monitor_ops++;
  int me = (rn & 31) << 1 | (lpid & 1);
  bool pass = slots_[me] == (int64_t)line;
  if (pass) {
    for (int k = 0; k < 64; k++)
      if (k != me && slots_[k] == (int64_t)line) slots_[k] = -1;
  } else {
    slots_[me] = (int64_t)line;
  }
  return pass;
}

void RefModel::monitor_unique_grant(int rn, int lpid, uint64_t line) {
  monitor_ops++;
  int me = (rn & 31) << 1 | (lpid & 1);
  for (int k = 0; k < 64; k++)
    if (k != me && slots_[k] == (int64_t)line) slots_[k] = -1;
}

void RefModel::monitor_clear(uint64_t line) {
  monitor_ops++;
  for (int k = 0; k < 64; k++)
    if (slots_[k] == (int64_t)line) slots_[k] = -1;
}

void RefModel::check_atomic(const char* who, int rn, const Txn& t, const LineData& operand, const LineData* returned) {
  LineRef& r = ref(t.line);
  close_overlays(t.line);
  int offset = (int)(t.addr & 63);
  AtomicShape s = atomic_shape(t.op, t.size, offset);
  if (!s.legal) {
    fail("%s %d: %s txn %02x completed without NDERR, but its shape is illegal (size %d, offset %d)", who, rn,
         req_op_name(t.op), t.id, t.size, offset);
    return;
  }
  atomics++;
  uint64_t target = 0;
  for (int i = 0; i < s.bytes; i++) target |= 1ull << (s.target + i);

  // Bytes the reference does not know are taken from the returned old value
  if (returned && (r.unknown & target)) {
    for (int i = 0; i < LINE_BYTES; i++)
      if (target >> i & 1 && r.unknown >> i & 1) r.base.b[i] = returned->b[i];
    r.unknown &= ~target;
  }
  bool known = !(r.unknown & target);
  LineData line = r.base, ret;
  atomic_apply(t.op, t.atomic_op, t.size, offset, operand, line, ret);

  if (returned) {
    uint64_t poisoned = granule_bytes(t.rpoison);
    int diff = -1;
    if (!equal_known(ret, *returned, poisoned, &diff))
      fail("%s %d: %s txn %02x line %llx offset %d size %d returned %02x at byte %d, expected %02x\n  got      %s\n"
           "  expected %s",
           who, rn, req_op_name(t.op), t.id, (unsigned long long)t.line, offset, t.size, returned->b[diff], diff,
           ret.b[diff], hex_line(*returned).c_str(), hex_line(ret).c_str());
  }

  // Store the new value, and keep bytes computed from unknown ones unknown. They are marked before the store,
  // because the store takes the snapshot that reads of the line are checked against.
  if (known) {
    store(-1, t.line, line, target);
  } else {
    r.unknown |= target;
    store(-1, t.line, line, 0);
  }

  // Drop the atomic's own snoop answers, so that no later read of the line takes them as its own
  r.snoops.clear();
}

void RefModel::contain(uint64_t line) {
  fenced_sets_.insert(line & (uint64_t)(env_.cfg.slc_sets - 1));
  degraded_sets_.insert(line & (uint64_t)(env_.cfg.sf_sets - 1));
  env_.sf_exempt_sets.insert(line & (uint64_t)(env_.cfg.sf_sets - 1));
}

void RefModel::clear_containment() {
  for (uint64_t set : degraded_sets_) env_.sf_exempt_sets.erase(set);
  fenced_sets_.clear();
  degraded_sets_.clear();
}

bool RefModel::fenced(uint64_t line) const {
  return fenced_sets_.count(line & (uint64_t)(env_.cfg.slc_sets - 1)) != 0;
}

void RefModel::check_contained_read(int rn, bool caching, const Txn& t, const char* who) {
  LineRef& r = ref(t.line);
  contained_reads++;

  // Collect the snoops of this transaction
  std::set<int> snooped;
  bool data = false;
  for (auto& s : r.snoops) {
    if (s.txn != (uint32_t)t.dbid || s.cycle < t.issue) continue;
    snooped.insert(s.rn);
    if (s.data) data = true;
  }

  // Check the broadcast in a degraded set
  if (degraded_sets_.count(t.line & (uint64_t)(env_.cfg.sf_sets - 1))) {
    int missed = 0, first = -1;
    for (int k = 0; k < env_.cfg.num_rnf; k++) {
      if ((caching && k == rn) || snooped.count(k)) continue;
      if (first < 0) first = k;
      missed++;
    }
    if (missed)
      fail("%s %d: %s txn %02x line %llx in a degraded set snooped %zu RN-Fs, %d missed (the first RN-F %d)", who,
           rn, req_op_name(t.op), t.id, (unsigned long long)t.line, snooped.size(), missed, first);
  }

  // Check the fenced miss
  if (!fenced(t.line)) return;
  if (data) {
    if (t.rerr != ERR_OK)
      fail("%s %d: %s txn %02x line %llx took cached data in a fenced set but got RespErr %d", who, rn,
           req_op_name(t.op), t.id, (unsigned long long)t.line, t.rerr);
    return;
  }
  fenced_misses++;
  if (t.rerr_beat[0] != ERR_DERR || t.rerr_beat[1] != ERR_DERR || t.rpoison != 0xff)
    fail("%s %d: %s txn %02x line %llx found no cached copy in a fenced set: RespErr %d/%d poison %02x, expected "
         "DERR/DERR poison ff",
         who, rn, req_op_name(t.op), t.id, (unsigned long long)t.line, t.rerr_beat[0], t.rerr_beat[1], t.rpoison);
}

void RefModel::check_read(int rn, const Txn& t, const char* who) {
  LineRef& r = ref(t.line);
  int resp = t.rresp;
  uint64_t poisoned = granule_bytes(t.rpoison);
  bool shared_read = t.op == REQ_READ_CLEAN || t.op == REQ_READ_SHARED || t.op == REQ_READ_NOT_SHARED_DIRTY;
  bool grant = shared_read || t.op == REQ_READ_UNIQUE;

  if (!grant) {
    // ReadOnce and ReadNoSnp: resp I and data from the window of the request
    if (resp != RESP_I) fail("%s %d: %s txn %02x line %llx granted %s, expected I", who, rn, req_op_name(t.op), t.id,
                             (unsigned long long)t.line, resp_name(resp));
    size_t n = r.history.size();
    if (n == 0 || r.history.front().cycle > t.first_issue) {
      if (n && r.history.front().cycle > t.first_issue && r.history.size() >= 2048)
        fail("%s %d: history of line %llx too short for the read window", who, rn, (unsigned long long)t.line);
    }
    for (size_t i = 0; i < n; i++) {
      const Snapshot& s = r.history[i];
      bool live_at_start = i + 1 == n || r.history[i + 1].cycle >= t.first_issue;
      if (!live_at_start) continue;
      if (equal_known(s.data, t.rdata, s.unknown | poisoned, nullptr)) return;
    }
    LineData cur = current(t.line);
    int diff = -1;
    equal_known(cur, t.rdata, r.unknown | poisoned, &diff);
    fail("%s %d: %s txn %02x line %llx (issued cycle %llu) returned data no write in its window matches; "
         "byte %d is %02x, latest %02x\n  got    %s\n  latest %s",
         who, rn, req_op_name(t.op), t.id, (unsigned long long)t.line, (unsigned long long)t.first_issue, diff,
         diff >= 0 ? t.rdata.b[diff] : 0, diff >= 0 ? cur.b[diff] : 0, hex_line(t.rdata).c_str(),
         hex_line(cur).c_str());
    return;
  }

  // Snoop answers that belong to this transaction. Take only those after the attempt that the slice accepted,
  // because a retried request can get the tracker entry that an earlier transaction to the line snooped under.
  bool pd = false, kept = false, partial = false;
  for (auto& s : r.snoops) {
    if (s.txn != (uint32_t)t.dbid || s.cycle < t.issue) continue;
    if (s.op != SNP_CLEAN && s.op != SNP_SHARED && s.op != SNP_NOT_SHARED_DIRTY && s.op != SNP_UNIQUE) continue;
    if (s.data && (s.resp & RESP_PD)) pd = true;
    if (s.data && (s.resp & RESP_PD) && s.mask != ~0ull) partial = true;
    if (s.data && !(s.resp & RESP_PD) && ((s.resp & 3) == RESP_SC || (s.resp & 3) == RESP_SD)) kept = true;
  }

  // ReadClean of a partial dirty line writes the completed line home and grants a clean state
  if (t.op == REQ_READ_CLEAN && partial) pd = false;

  bool legal;
  if (t.op == REQ_READ_CLEAN) {
    legal = resp == RESP_UC || resp == RESP_SC;
  } else if (shared_read) {
    legal = resp == RESP_UC || resp == RESP_SC || resp == RESP_UD_PD;
  } else {
    legal = resp == RESP_UC || resp == RESP_UD_PD;
  }
  if (!legal) {
    fail("%s %d: %s txn %02x line %llx granted %s, not a legal grant", who, rn, req_op_name(t.op), t.id,
         (unsigned long long)t.line, resp_name(resp));
  } else if (pd && resp != RESP_UD_PD) {
    fail("%s %d: %s txn %02x line %llx: the owner passed dirty data (snoop txn %02x) but the grant is %s, not UD_PD",
         who, rn, req_op_name(t.op), t.id, (unsigned long long)t.line, t.dbid, resp_name(resp));
  } else if (!pd && resp == RESP_UD_PD) {
    fail("%s %d: %s txn %02x line %llx granted UD_PD but no snoop of txn %02x passed dirty data", who, rn,
         req_op_name(t.op), t.id, (unsigned long long)t.line, t.dbid);
  } else if (kept && resp != RESP_SC) {
    fail("%s %d: %s txn %02x line %llx: the owner kept a shared copy but the grant is %s, not SC", who, rn,
         req_op_name(t.op), t.id, (unsigned long long)t.line, resp_name(resp));
  }

  // A unique grant needs every other cache to be without the line
  if (resp == RESP_UC || resp == RESP_UD_PD) {
    for (auto& other : env_.rnf) {
      if (other->index == rn) continue;
      LineState s = other->state_of(t.line);
      if (s != LS_I)
        fail("%s %d: %s txn %02x line %llx granted %s while RN-F %d holds it in %s", who, rn, req_op_name(t.op), t.id,
             (unsigned long long)t.line, resp_name(resp), other->index, state_name(s));
    }
  }

  // The data must be the latest value of the line
  close_overlays(t.line);
  int diff = -1;
  if (!equal_known(r.base, t.rdata, r.unknown | poisoned, &diff)) {
    fail("%s %d: %s txn %02x line %llx granted %s with stale data: byte %d is %02x, latest %02x\n  got    %s\n  latest %s",
         who, rn, req_op_name(t.op), t.id, (unsigned long long)t.line, resp_name(resp), diff, t.rdata.b[diff],
         r.base.b[diff], hex_line(t.rdata).c_str(), hex_line(r.base).c_str());
  }
  if (r.unknown & ~poisoned) {
    for (int i = 0; i < LINE_BYTES; i++)
      if ((r.unknown & ~poisoned) >> i & 1) r.base.b[i] = t.rdata.b[i];
    r.unknown &= poisoned;
    snapshot(t.line);
  }
  r.snoops.clear();
  grants++;
}

void RefModel::check_comp(int rn, const Txn& t, int resp) {
  LineRef& r = ref(t.line);
  int want = (t.op == REQ_CLEAN_UNIQUE || t.op == REQ_MAKE_UNIQUE) ? RESP_UC : RESP_I;
  if (resp != want)
    fail("RN %d: Comp for %s txn %02x line %llx has resp %s, expected %s", rn, req_op_name(t.op), t.id,
         (unsigned long long)t.line, resp_name(resp), resp_name(want));
  if (want == RESP_UC) {
    for (auto& other : env_.rnf) {
      if (other->index == rn) continue;
      LineState s = other->state_of(t.line);
      if (s != LS_I)
        fail("RN-F %d: %s txn %02x line %llx completed while RN-F %d holds it in %s", rn, req_op_name(t.op), t.id,
             (unsigned long long)t.line, other->index, state_name(s));
    }
    close_overlays(t.line);
    r.snoops.clear();
    grants++;
  }
  // Only a copy held since before the request must have been snooped, because the Comp of a
  // request without CompAck can reach the requester after a later transaction has completed.
  if (t.op == REQ_CLEAN_INVALID || t.op == REQ_MAKE_INVALID || t.op == REQ_CLEAN_SHARED) {
    for (auto& other : env_.rnf) {
      if (other->index == rn) continue;
      auto it = other->cache().find(t.line);
      if (it == other->cache().end() || it->second.acquired >= t.first_issue) continue;
      LineState s = it->second.state;
      bool bad = t.op == REQ_CLEAN_SHARED ? is_dirty(s) && it->second.dirtied < t.first_issue : s != LS_I;
      if (bad)
        fail("RN %d: %s txn %02x line %llx completed while RN-F %d still holds it in %s", rn, req_op_name(t.op),
             t.id, (unsigned long long)t.line, other->index, state_name(s));
    }
  }
  if (t.op == REQ_MAKE_INVALID) make_invalid_done(t.line);
}

bool RefModel::sf_lists(uint64_t line, int rn, int* state, int* owner) {
  uint32_t presence = 0;
  if (!env_.sf_lookup(line, &presence, state, owner)) return false;
  return presence >> rn & 1;
}

void RefModel::check_invariants() {
  struct Holder {
    int rn;
    LineState st;
    const CacheLine* cl;
  };
  std::map<uint64_t, std::vector<Holder>> holders;
  for (auto& r : env_.rnf)
    for (auto& kv : r->cache())
      if (kv.second.state != LS_I) holders[kv.first].push_back({r->index, kv.second.state, &kv.second});

  for (auto& kv : holders) {
    uint64_t line = kv.first;
    auto& hs = kv.second;

    // Single writer or multiple readers
    int uniques = 0, sds = 0;
    for (auto& h : hs) {
      if (is_unique(h.st)) uniques++;
      if (h.st == LS_SD) sds++;
    }
    if ((uniques && hs.size() > 1) || sds > 1) {
      std::string s;
      for (auto& h : hs) s += " RN-F" + std::to_string(h.rn) + ":" + state_name(h.st);
      fail("line %llx breaks single writer or multiple readers:%s", (unsigned long long)line, s.c_str());
      return;
    }

    // Every copy holds the latest value
    LineRef& r = ref(line);
    for (auto& h : hs) {
      uint64_t valid = ~0ull;
      if (h.st == LS_UCE) valid = 0;
      if (h.st == LS_UDP) valid = h.cl->dirty_mask;
      valid &= ~granule_bytes(h.cl->poison);
      int diff = -1;
      if (!equal_known(r.base, h.cl->data, r.unknown | ~valid, &diff)) {
        fail("RN-F %d holds line %llx in %s with data that is not the latest: byte %d is %02x, latest %02x", h.rn,
             (unsigned long long)line, state_name(h.st), diff, h.cl->data.b[diff], r.base.b[diff]);
        return;
      }
    }

    // Snoop-filter exactness over the rows and the victim buffer
    // A line whose copy-back is under way leaves the snoop filter when the slice serves the request,
    // before the requester sends its data, and its transaction keeps every other request to the line
    // waiting, so exactness is not required of it.
    if (!env_.cfg.check_sf || env_.sf_exempt_sets.count(line & (env_.cfg.sf_sets - 1))) continue;
    for (auto& h : hs) {
      if (is_copy_back(env_.rnf[h.rn]->pending_op(line))) continue;
      int st = 0, owner = 0;
      sf_checks++;
      bool in_row = sf_lists(line, h.rn, &st, &owner);

      // A cache filled by DCT is listed by the result pass after SnpRespFwded, which can come after the data
      auto fill = direct_fills_.find({line, h.rn});
      if (fill != direct_fills_.end()) {
        bool owner_ok = !(is_unique(h.st) || h.st == LS_SD) || (in_row && owner == h.rn);
        if (in_row && owner_ok) {
          direct_fills_.erase(fill);
        } else if (env_.now - fill->second <= env_.cfg.direct_sf_grace) {
          continue;
        } else {
          fail("RN-F %d took line %llx by a direct transfer in cycle %llu, and the SF still does not list it as "
               "%s %llu cycles later",
               h.rn, (unsigned long long)line, (unsigned long long)fill->second, owner_ok ? "a holder" : "the owner",
               (unsigned long long)(env_.now - fill->second));
          return;
        }
      }
      if (!in_row && !env_.vb_lists(line, h.rn)) {
        uint64_t set = line & (env_.cfg.sf_sets - 1);
        fail("RN-F %d holds line %llx in %s, but neither SF set %llu (bank %llu, row %llu) nor the victim buffer "
             "lists it",
             h.rn, (unsigned long long)line, state_name(h.st), (unsigned long long)set,
             (unsigned long long)(set & 3), (unsigned long long)(set >> 2));
        return;
      }
      if (!in_row) continue;
      bool needs_owner = is_unique(h.st) || h.st == LS_SD;
      if (needs_owner) {
        // A stash target is listed from the stash's request pass, so until the owner has been snooped the
        // entry names the owner with a second holder
        bool early_target = st == SF_OWNED && stash_pending(line);
        bool ok = owner == h.rn && (st == SF_UNIQUE || (h.st == LS_SD && st == SF_OWNED) || early_target);
        if (!ok) {
          fail("RN-F %d holds line %llx in %s, but the SF entry is state %d owner %d", h.rn, (unsigned long long)line,
               state_name(h.st), st, owner);
          return;
        }
      }
    }
  }
}

void RefModel::final_check() {
  stash_final_check();
  env_.dvm->final_check();
  int bad = 0;
  for (auto& kv : lines_) {
    uint64_t line = kv.first;
    close_overlays(line);
    LineRef& r = kv.second;
    uint64_t skip = r.unknown | granule_bytes(env_.mem->poison(line));
    for (auto& rn : env_.rnf) {
      auto it = rn->cache().find(line);
      if (it == rn->cache().end()) continue;
      if (it->second.state == LS_UD || it->second.state == LS_SD) skip = ~0ull;
      if (it->second.state == LS_UDP) skip |= it->second.dirty_mask;
    }
    int diff = -1;
    const LineData& m = env_.mem->line(line);
    if (!equal_known(r.base, m, skip, &diff)) {
      if (bad++ < 4)
        fail("end of test: memory line %llx differs from the reference at byte %d (%02x, reference %02x)\n  memory    %s\n  reference %s",
             (unsigned long long)line, diff, m.b[diff], r.base.b[diff], hex_line(m).c_str(), hex_line(r.base).c_str());
    }
  }
}

void LineCleaner::start(Env& env, std::vector<uint64_t> lines) {
  todo_.assign(lines.begin(), lines.end());
  by_ = !env.rni.empty() ? env.rni[0].get() : env.rnf.empty() ? nullptr : env.rnf[0].get();
  if (!by_ && !todo_.empty()) fail("no requester to send CleanInvalid");
  for (uint64_t l : todo_)
    if (by_ && by_->caching && by_->state_of(l) != LS_I)
      fail("RN-F %d still holds line %llx, so it cannot clean it", by_->index, (unsigned long long)l);
}

void LineCleaner::start_all(Env& env) { start(env, env.refm->lines()); }

bool LineCleaner::step(Env& env) {
  // Keep a few requests in flight, so that the tracker is not held full
  while (by_ && !todo_.empty() && by_->outstanding() < 16) {
    uint64_t l = todo_.front();
    if (by_->busy(l) || by_->issue(REQ_CLEAN_INVALID, l, false, by_->qos_class) < 0) break;
    todo_.pop_front();
    issued++;
  }
  if (!todo_.empty() || !env.quiesced()) {
    quiet_since_ = 0;
    return false;
  }
  if (!quiet_since_) quiet_since_ = env.now;
  return env.now - quiet_since_ >= 100;
}

std::function<bool(Env&)> clean_step(std::vector<uint64_t> lines) {
  auto cleaner = std::make_shared<LineCleaner>();
  auto started = std::make_shared<bool>(false);
  return [cleaner, started, lines](Env& e) {
    if (!*started) {
      *started = true;
      if (lines.empty()) {
        cleaner->start_all(e);
      } else {
        cleaner->start(e, lines);
      }
    }
    return cleaner->step(e);
  };
}

// DVM node

DvmRef::DvmRef(Env& env) : env_(env) {}

void DvmRef::reset() {
  ops_.clear();
  by_id_.clear();
  order_.clear();
  last_seq_.clear();
  no_dbid_.clear();
  owed_answers_.clear();
  owed_beats_.clear();
  max_broadcast_seq_ = 0;
  last_id_ = -1;
}

bool DvmRef::legal(uint32_t src) const {
  const Config& c = env_.cfg;
  if (!c.dvm_en) return false;
  if (src >= c.rnf_base && src < c.rnf_base + NUM_RNF) return true;
  if (src >= c.rni_base && src < c.rni_base + NUM_RNI) return c.dvm_rnd_mask >> (src - c.rni_base) & 1;
  return false;
}

bool DvmRef::participant(uint32_t nid) const {
  const Config& c = env_.cfg;
  if (nid >= c.rnf_base && nid < c.rnf_base + NUM_RNF) return c.dvm_rnf_mask >> (nid - c.rnf_base) & 1;
  if (nid >= c.rni_base && nid < c.rni_base + NUM_RNI) return c.dvm_rnd_mask >> (nid - c.rni_base) & 1;
  return false;
}

std::vector<uint32_t> DvmRef::targets_of(uint32_t src) const {
  std::vector<uint32_t> t;
  for (uint32_t k = 0; k < NUM_RNF; k++)
    if ((env_.cfg.dvm_rnf_mask >> k & 1) && env_.cfg.rnf_base + k != src) t.push_back(env_.cfg.rnf_base + k);
  for (uint32_t j = 0; j < NUM_RNI; j++)
    if ((env_.cfg.dvm_rnd_mask >> j & 1) && env_.cfg.rni_base + j != src) t.push_back(env_.cfg.rni_base + j);
  return t;
}

// The slot's watchdog counts from its allocation, which follows the sampling of the request
bool DvmRef::may_expire(const Op& op) const {
  uint64_t limit = (uint64_t)env_.cfg.wdog_limit * 256;
  uint64_t early = limit > 256 ? limit - 256 : 0;
  return env_.now >= op.sampled_at + early;
}

bool DvmRef::all_answered(const Op& op, uint64_t before) const {
  for (auto& kv : op.targets)
    if (kv.second.parts != 3 || !kv.second.answered || kv.second.answer_at >= before) return false;
  return true;
}

bool DvmRef::finished(const Op& op) const {
  if (op.state != 2) return false;
  if (may_expire(op)) return true;
  return op.beat && (!op.broadcast() || all_answered(op, env_.now));
}

std::string DvmRef::describe(const Op& op) const {
  char b[128];
  snprintf(b, sizeof b, "DVMOp %s of node %u txn %02x (ID %02x)", dvm_type_name(op.type), op.src, op.txn,
           op.dbid & 0xff);
  return b;
}

void DvmRef::stray(const char* what, uint32_t src, uint32_t txn) {
  strays++;
  if (!expect_strays) fail("DVM %s from node %u with TxnID %02x, which no live operation waits for", what, src, txn);
}

void DvmRef::sent(uint32_t src, const DvmTxn& t) {
  if (t.with_credit || t.retries) return;
  auto& open = no_dbid_[src];
  if (t.type == DVM_SYNC && !open.empty())
    fail("node %u sent a Sync (txn %02x) while its earlier DVMOp txn %02x had no DBIDResp", src, t.id, *open.begin());
  open.insert((uint32_t)t.id);
}

void DvmRef::req_sampled(const ReqFlit& f, uint64_t at, uint32_t par_xor) {
  // A header parity error drops the flit at link RX
  if (par_xor) return;
  sampled++;
  uint32_t k = key(f.src_id, f.txn_id);
  auto it = ops_.find(k);
  if (it != ops_.end() && it->second.state != 1) {
    fail("node %u sent DVMOp txn %02x while that TxnID was still outstanding", f.src_id, f.txn_id);
    return;
  }
  Op& op = ops_[k];
  op.src = f.src_id;
  op.txn = f.txn_id;
  op.seq = ++seq_;
  op.sampled_at = at;
  op.qos = f.qos;
  op.part1 = f.addr >> 4 & DVM_PART_MASK;
  op.type = dvm_type_of(op.part1);
  op.legal = legal(f.src_id) && !f.exp_comp_ack;
  op.state = 0;
  if (op.legal) {
    order_.push_back({k, op.seq, 0, -1});
  } else {
    illegal++;
  }
}

void DvmRef::retry(uint32_t src, const DvmTxn& t, const RspFlit& f) {
  auto it = ops_.find(key(src, (uint32_t)t.id));
  if (it == ops_.end() || it->second.state != 0) {
    fail("RetryAck for DVMOp txn %02x of node %u, which the slice has not taken", t.id, src);
    return;
  }
  Op& op = it->second;
  if (op.legal && f.pcrd_type != PCRD_DVM)
    fail("RetryAck for %s has pcrd_type %u, expected the DVM type 4", describe(op).c_str(), f.pcrd_type);
  if (!op.legal && f.pcrd_type == PCRD_DVM)
    fail("RetryAck for the illegal %s has the DVM pcrd_type", describe(op).c_str());
  op.state = 1;
  retries++;
  settle(op, 1);
}

void DvmRef::grant(uint32_t) { grants++; }

void DvmRef::dbid(uint32_t src, const DvmTxn& t, const RspFlit& f) {
  uint32_t k = key(src, (uint32_t)t.id);
  auto it = ops_.find(k);
  if (it == ops_.end() || it->second.state != 0) {
    fail("DBIDResp for DVMOp txn %02x of node %u, which the slice has not taken", t.id, src);
    return;
  }
  Op& op = it->second;
  op.dbid = (int)f.dbid;
  if (f.resp_err != ERR_OK) fail("DBIDResp for %s has RespErr %u", describe(op).c_str(), f.resp_err);
  if (op.legal) {
    if (!is_dvm_id(f.dbid)) {
      fail("DBIDResp for %s has DBID %02x, outside the DVM range 0x50 to 0x57", describe(op).c_str(), f.dbid);
      return;
    }
    auto held = by_id_.find(f.dbid);
    if (held != by_id_.end()) {
      fail("DBID %02x given to %s while %s still holds it", f.dbid, describe(op).c_str(),
           describe(ops_[held->second]).c_str());
      return;
    }
    by_id_[f.dbid] = k;
    if (by_id_.size() > 4) fail("%zu DVM operations live at once, beyond the 4 slots", by_id_.size());
    max_live = std::max<uint64_t>(max_live, by_id_.size());
    for (uint32_t n : targets_of(src)) op.targets[n] = Target();
    if (op.seq < max_broadcast_seq_)
      fail("%s was accepted before an operation that has already been broadcast", describe(op).c_str());
    accepted++;
  } else if (f.dbid >= TRK_ENTRIES) {
    fail("DBIDResp for the illegal %s has DBID %02x, outside the tracker range", describe(op).c_str(), f.dbid);
  }
  op.state = 2;
  no_dbid_[src].erase((uint32_t)t.id);
  settle(op, 2);
}

// Slots are allocated in ring order and each allocation flips the slot's generation, so accepted operations
// take the IDs 0x50 to 0x57 in turn
void DvmRef::settle(const Op& op, int state) {
  if (op.legal)
    for (auto& a : order_)
      if (a.key == key(op.src, op.txn) && a.seq == op.seq) {
        a.state = state;
        a.id = op.dbid;
      }
  resolve_order();
}

void DvmRef::resolve_order() {
  while (!order_.empty() && order_.front().state != 0) {
    const Attempt& a = order_.front();
    if (a.state == 2) {
      if (last_id_ >= 0) {
        int want = (int)DVM_ID_BASE + (last_id_ - (int)DVM_ID_BASE + 1) % (int)DVM_ID_COUNT;
        if (a.id != want)
          fail("DVMOp txn %02x of node %u has ID %02x, but the operation accepted before it had %02x, so ring order "
               "gives %02x",
               a.key & 0xff, a.key >> 8, a.id, last_id_, want);
        ids_checked++;
      }
      last_id_ = a.id;
    }
    order_.pop_front();
  }
}

void DvmRef::dat_sampled(const DatFlit& f, uint64_t at, uint32_t par_xor) {
  if (par_xor & ~0xfu) return;
  if (on_beat) on_beat(f, at);

  // The first beat from a node that owes one to an expired use of the slot is that late beat
  auto owed = owed_beats_.find(f.txn_id);
  if (owed != owed_beats_.end() && owed->second.erase(f.src_id)) {
    stray("late data beat", f.src_id, f.txn_id);
    return;
  }
  auto b = by_id_.find(f.txn_id);
  if (b == by_id_.end()) {
    stray("data beat", f.src_id, f.txn_id);
    return;
  }
  Op& op = ops_[b->second];
  if (op.beat || f.src_id != op.src) {
    stray("data beat", f.src_id, f.txn_id);
    return;
  }
  uint64_t g0;
  std::memcpy(&g0, f.data, 8);
  op.beat = true;
  op.beat_at = at;
  op.part2 = g0 & DVM_PART_MASK;
  op.poisoned = (f.poison & 1) || (par_xor & 1);
  if (!op.broadcast()) not_broadcast++;
}

void DvmRef::rsp_sampled(const RspFlit& f, uint64_t at, uint32_t par_xor) {
  if (par_xor) return;
  if (on_answer) on_answer(f, at);
  answers++;

  // Likewise the first answer from a target that owes one to an expired use of the slot
  auto owed = owed_answers_.find(f.txn_id);
  if (owed != owed_answers_.end() && owed->second.erase(f.src_id)) {
    stray("late answer", f.src_id, f.txn_id);
    return;
  }
  auto b = by_id_.find(f.txn_id);
  if (b == by_id_.end()) {
    stray("answer", f.src_id, f.txn_id);
    return;
  }
  Op& op = ops_[b->second];
  auto t = op.targets.find(f.src_id);
  if (t == op.targets.end() || t->second.parts != 3 || t->second.answered) {
    stray("answer", f.src_id, f.txn_id);
    return;
  }
  t->second.answered = true;
  t->second.answer_at = at;
  if (f.opcode != RSP_SNP_RESP || f.resp != RESP_I || f.resp_err != ERR_OK) {
    op.bad_answer = true;
    bad_answers++;
  }
}

void DvmRef::snoop(const SnpFlit& f) {
  if (on_snoop) on_snoop(f);
  snoop_flits++;
  if (f.src_id != env_.cfg.slice_nid) fail("SnpDVMOp txn %02x from node %u, not the slice", f.txn_id, f.src_id);
  auto b = by_id_.find(f.txn_id);
  if (b == by_id_.end()) {
    fail("SnpDVMOp txn %02x to node %u names no live DVM operation", f.txn_id, f.tgt_id);
    return;
  }
  Op& op = ops_[b->second];
  std::string what = describe(op);
  if (!op.beat) {
    fail("%s was broadcast before its data beat arrived", what.c_str());
    return;
  }
  if (!op.broadcast()) {
    fail("%s was broadcast, but its %s", what.c_str(), op.poisoned ? "payload is poisoned" : "type is reserved");
    return;
  }
  auto t = op.targets.find(f.tgt_id);
  if (t == op.targets.end()) {
    fail("%s went to node %u, %s", what.c_str(), f.tgt_id,
         f.tgt_id == op.src ? "its own requester" : "which is not a participant");
    return;
  }
  if (f.fwd_nid != op.src || f.qos != op.qos || f.fwd_txn_id || f.ret_to_src || f.do_not_go_to_sd)
    fail("%s to node %u has fwd_nid %u qos %u fwd_txn_id %02x ret_to_src %u do_not_go_to_sd %u, expected the "
         "requester %u, qos %u and zero",
         what.c_str(), f.tgt_id, f.fwd_nid, f.qos, f.fwd_txn_id, f.ret_to_src, f.do_not_go_to_sd, op.src, op.qos);

  // Older operations: broadcast first, and finished before a Sync
  if (op.flits == 0) {
    for (auto& kv : ops_) {
      const Op& o = kv.second;
      if (&o == &op || o.state != 2 || !o.legal || o.seq > op.seq || may_expire(o)) continue;
      if (!o.beat) {
        fail("%s was broadcast before the data beat of the older %s arrived", what.c_str(), describe(o).c_str());
      } else if (o.broadcast() && o.flits < 2 * (int)o.targets.size()) {
        fail("%s started its broadcast before the older %s had finished its own (%d of %zu flits)", what.c_str(),
             describe(o).c_str(), o.flits, 2 * o.targets.size());
      } else if (op.type == DVM_SYNC && !finished(o)) {
        fail("%s was broadcast before the older %s had every answer", what.c_str(), describe(o).c_str());
      }
    }
    op.first_flit_at = env_.now;
    max_broadcast_seq_ = std::max(max_broadcast_seq_, op.seq);
    broadcasts++;
  }
  op.flits++;

  int part_no = (int)(f.addr & 1);
  uint64_t part = f.addr >> 1 & DVM_PART_MASK;
  Target& tg = t->second;
  if (part_no == 0) {
    if (tg.parts & 1) fail("%s: part 1 to node %u twice", what.c_str(), f.tgt_id);
    if (part != op.part1)
      fail("%s: part 1 to node %u is %011llx, expected %011llx", what.c_str(), f.tgt_id, (unsigned long long)part,
           (unsigned long long)op.part1);
    auto last = last_seq_.find(f.tgt_id);
    if (last != last_seq_.end() && last->second >= op.seq)
      fail("%s reached node %u after a younger operation", what.c_str(), f.tgt_id);
    last_seq_[f.tgt_id] = op.seq;
    tg.parts |= 1;
    tg.first_at = env_.now;
  } else {
    if (!(tg.parts & 1)) fail("%s: part 2 to node %u before part 1", what.c_str(), f.tgt_id);
    if (tg.parts & 2) fail("%s: part 2 to node %u twice", what.c_str(), f.tgt_id);
    if (part != op.part2)
      fail("%s: part 2 to node %u is %011llx, expected %011llx", what.c_str(), f.tgt_id, (unsigned long long)part,
           (unsigned long long)op.part2);
    tg.parts |= 2;
  }
}

void DvmRef::comp(uint32_t src, const DvmTxn& t, const RspFlit& f) {
  auto it = ops_.find(key(src, (uint32_t)t.id));
  if (it == ops_.end() || it->second.state != 2) {
    fail("Comp for DVMOp txn %02x of node %u, which the slice has not accepted", t.id, src);
    return;
  }
  Op& op = it->second;
  std::string what = describe(op);
  if (f.resp != RESP_I) fail("Comp of %s has resp %s", what.c_str(), resp_name(f.resp));
  int want = ERR_NDERR;
  bool either = false;
  if (op.legal) {
    bool expire = may_expire(op);
    if (op.part1 != t.part1) fail("%s: the slice took part 1 %011llx, the requester sent %011llx", what.c_str(),
                                  (unsigned long long)op.part1, (unsigned long long)t.part1);
    if (op.beat && !op.poisoned && op.part2 != t.part2)
      fail("%s: the slice took part 2 %011llx, the requester sent %011llx", what.c_str(), (unsigned long long)op.part2,
           (unsigned long long)t.part2);
    if (!op.beat && !expire) {
      fail("Comp of %s before its data beat arrived", what.c_str());
      return;
    }
    if (!op.beat) {
      want = ERR_NDERR;
    } else if (op.type > DVM_SYNC) {
      want = ERR_NDERR;
    } else if (op.poisoned) {
      want = ERR_DERR;
    } else {
      bool all = all_answered(op, env_.now);
      if (!all && !expire) {
        for (auto& kv : op.targets)
          if (kv.second.parts != 3 || !kv.second.answered) {
            fail("Comp of %s before node %u %s", what.c_str(), kv.first,
                 kv.second.parts != 3 ? "received both parts" : "answered");
            return;
          }
      }
      want = op.bad_answer || !all ? ERR_NDERR : ERR_OK;
      either = expire;
    }
  }
  if ((int)f.resp_err != want && !(either && f.resp_err == ERR_NDERR))
    fail("Comp of %s has RespErr %u, expected %d", what.c_str(), f.resp_err, want);
  if (f.resp_err != ERR_OK) comp_errors++;

  // Note what an expired use still owes, so that a late answer or beat is not counted for a later use of the ID
  if (op.legal && f.resp_err == ERR_NDERR && may_expire(op)) {
    if (!op.beat) owed_beats_[(uint32_t)op.dbid].insert(src);
    for (auto& kv : op.targets)
      if ((kv.second.parts & 1) && !kv.second.answered) owed_answers_[(uint32_t)op.dbid].insert(kv.first);
  }
  completed++;
  if (op.type == DVM_SYNC && op.legal) syncs++;
  auto held = by_id_.find((uint32_t)op.dbid);
  if (op.legal && held != by_id_.end() && held->second == it->first) by_id_.erase(held);
  no_dbid_[src].erase((uint32_t)t.id);
  ops_.erase(it);
}

void DvmRef::final_check() {
  int n = 0;
  for (auto& kv : ops_) {
    const Op& op = kv.second;
    if (n++ < 4)
      fail("end of test: %s is still open (state %d, beat %d, %d flits)", describe(op).c_str(), op.state, op.beat,
           op.flits);
  }
}

void DvmRef::report() const {
  note("dvm: %llu DVMOps sampled, %llu accepted, %llu completed (%llu Syncs, %llu with an error), %llu retried, "
       "%llu DVM grants, %llu broadcasts of %llu flits, %llu answers, %llu illegal, %llu not broadcast, %llu "
       "strays, %llu IDs checked, %llu live at most",
       (unsigned long long)sampled, (unsigned long long)accepted, (unsigned long long)completed,
       (unsigned long long)syncs, (unsigned long long)comp_errors, (unsigned long long)retries,
       (unsigned long long)grants, (unsigned long long)broadcasts, (unsigned long long)snoop_flits,
       (unsigned long long)answers, (unsigned long long)illegal, (unsigned long long)not_broadcast,
       (unsigned long long)strays, (unsigned long long)ids_checked, (unsigned long long)max_live);
}

}  // namespace ehn
