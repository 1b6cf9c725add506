// Slice testbench models and environment
#pragma once

#include <functional>
#include <memory>

#include "ehn_tb.h"
#include "ehn_tb_dvm.h"

namespace ehn {

class Env;

// Pseudo operations of the traffic generator
constexpr int OP_STORE = 0x40;
constexpr int OP_DROP = 0x41;
constexpr int OP_EXCL_LOAD = 0x42;  // exclusive load, then the exclusive store
constexpr int OP_ATOMIC = 0x43;     // an atomic of random type, size and alignment
// Counters of the bound stall probe
constexpr int PERF_COUNTS = 64;

// Knobs of one test
struct Config {
  uint64_t seed = 1;
  int sf_sets = 4096;
  int slc_sets = 2048;

  uint32_t slice_nid = 100;
  uint32_t mem_nid = 120;
  uint32_t rnf_base = 4;
  uint32_t rni_base = 40;
  uint32_t slice_idx = 0;
  uint64_t region_base = 0x40000000ull;
  int region_log2 = 30;

  int num_rnf = 8;
  int num_rni = 2;
  std::vector<uint64_t> footprint;  // line addresses

  // Traffic
  double issue_prob = 0.3;
  int max_outstanding = 8;
  int cache_lines = 12;
  bool allow_uce = true;
  bool allow_udp = false;
  int comp_ack_delay_max = 6;
  int wdata_delay_max = 6;
  int snoop_delay_max = 4;
  bool snoop_keep = false;  // prefer answers that keep the line
  bool hold_while_retried = false;
  std::map<int, int> rnf_weights;
  std::map<int, int> rni_weights;
  std::vector<int> class_of_rn;  // QoS class per requester (RN-F first, then RN-I), empty: 0

  // Link partner
  double in_flit_prob = 0.7;
  int tx_credits_min = 1;
  int tx_credits_max = 16;
  int credit_delay_max = 8;
  double credit_return_prob = 0.8;

  // Messages between the models that bypass the slice
  int mesh_delay_max = 2;
  double fwd_drop_prob = 0.15;  // a clean owner drops the line before a forwarding snoop
  uint64_t direct_sf_grace = 2000;  // cycles a direct fill may go unlisted before the result pass

  // Stash: the STASH_EN value the test has written, how often a free target pulls, and how often a random
  // stash request names a target that is not valid
  uint32_t stash_en = 0;
  double stash_accept_prob = 0.5;
  double stash_invalid_prob = 0.25;

  // Memory
  int mem_lat_min = 40;
  int mem_lat_max = 200;
  double mem_split_comp_prob = 0.3;

  // SRAM bit flips (0 = off)
  uint32_t flip1_in = 0;
  uint32_t flip2_in = 0;

  // Error paths: requesters take RespErr and poison on reads, memory keeps poisoned write data
  bool accept_data_errors = false;
  bool mem_accept_poison = false;

  // Registers
  int floors[4] = {0, 0, 0, 0};
  uint32_t wdog_limit = 0xfff;

  // DVM registers as programmed, which the DVM reference model reads
  bool dvm_en = false;
  uint32_t dvm_rnf_mask = 0;
  uint32_t dvm_rnd_mask = 0;

  // Checks
  uint64_t watchdog_cycles = 20000;
  uint64_t progress_every = 5000;
  bool check_sf = true;
  bool check_grant_bound = false;
  int grant_bound = 48;
  // Retried requests with more credits owed ahead than this are measured and not held to the bound
  uint64_t grant_check_owed_max = ~0ull;
  uint64_t grant_check_from = 0;  // cycle from which the bound is checked
  bool rand_init = false;
  bool allow_irq = false;
};

// One SRAM array: rows of width bits, random initial contents
class SramArray {
 public:
  SramArray(std::string name, int rows, int width, Rng& rng);
  Bits read(int row, Rng& rng, const Config& cfg);
  void write(int row, const Bits& data);
  const Bits& peek(int row) const { return rows_[row]; }
  void upset(int row, int bit) { rows_[row].flip(bit); }
  int rows() const { return (int)rows_.size(); }
  int width() const { return width_; }
  uint64_t reads = 0, writes = 0, flips1 = 0, flips2 = 0;
  std::string name;
  bool flips_on = true;
  // Protected words of a row as (low bit, width), so that a double flip stays in one word
  std::vector<std::pair<int, int>> words;
  // Bits inverted by the last flip, the second -1 for a single flip
  int flip_at[2] = {-1, -1};
  std::function<void(int row, int bits)> on_flip;
  std::function<void(int row)> on_read;
  std::function<void(int row, Bits& data)> on_write;

 private:
  int width_;
  std::vector<Bits> rows_;
};

// Outbound flits queued by the models toward one inbound slice channel
struct InLink {
  std::deque<Bits> queue;
  std::deque<uint32_t> par_xor;
  int credits = 0;
  uint64_t sent = 0;
  bool valid_next = false;
  Bits flit_next;
  uint32_t par_xor_next = 0;
};

// Credits the partner gives the slice on one outbound channel
struct OutLink {
  int total = 16;
  int held_by_slice = 0;
  int to_return = 0;
  std::deque<uint64_t> return_at;
  bool lcrdv_next = false;
  uint64_t received = 0;
};

// A requester transaction
struct Txn {
  int id = 0;
  int op = 0;
  uint64_t line = 0;
  uint64_t addr = 0;
  bool exp_comp_ack = false;
  int qos = 0;
  int pcrd_type = 0;
  bool with_credit = false;
  bool expect_error = false;
  bool maybe_error = false;  // a read that may complete through the error flow instead
  bool waiting_credit = false;
  uint64_t first_issue = 0;
  uint64_t issue = 0;
  uint64_t retry_cycle = 0;
  uint64_t retry_grant_mark = 0;
  uint64_t retry_owed_ahead = 0;  // credits the slice owed at this request's RetryAck
  int retries = 0;
  // read side
  LineData rdata;
  bool beat_seen[2] = {false, false};
  int rresp = -1;
  int rerr = -1;
  int rerr_beat[2] = {-1, -1};
  uint8_t rpoison = 0;  // one bit per granule of the line
  int dbid = -1;
  // write side
  LineData wdata;
  uint64_t wmask = 0;
  uint8_t wpoison = 0;
  bool dbid_seen = false;
  bool data_sent = false;
  uint64_t data_send_at = 0;
  bool comp_seen = false;
  bool ack_pending = false;
  uint64_t ack_at = 0;
  int ack_dbid = 0;
  uint32_t home = 0;
  LineState state_at_issue = LS_I;
  bool snooped = false;
  uint64_t first_data_at = 0;  // cycle the first CompData beat left the slice
  // Exclusives and atomics
  bool excl = false;
  int lpid = 0;
  int size = 6;
  int atomic_op = 0;
  int excl_result = -1;  // 1 passed, 0 failed
  bool drop_data = false;
  int want_derr = 0;  // atomic: 1 when its inputs are poisoned
  // Direct transfers
  uint32_t data_src = 0;  // node that sent the CompData
  bool dwt = false;
  uint32_t data_tgt = 0;
  int data_txn = 0;
  uint64_t dbid_at = 0;
  uint64_t comp_at = 0;
  uint64_t done_at = 0;
  // Stash target as sent
  uint32_t stash_nid = 0;
  bool stash_valid = false;
  uint64_t serial = 0;  // order of issue at its requester
};

// Options of the next request a requester issues
struct ReqExtras {
  bool excl = false;
  int lpid = 0;
  int size = 6;
  int offset = 0;
  int atomic_op = 0;
};

struct CacheLine {
  LineState state = LS_I;
  LineData data;
  uint8_t poison = 0;
  uint64_t dirty_mask = 0;  // UDP bytes
  uint64_t acquired = 0;
  uint64_t dirtied = 0;
};

struct SnpAnswer {
  bool data;
  uint8_t resp;
  LineState next;
  bool fwd = false;  // CompData to the requester and SnpRespFwded
  uint8_t fwd_state = 0;
};

std::vector<SnpAnswer> legal_fwd_answers(int op, LineState st);

// Operand placement of an atomic, from the specification's rules
struct AtomicShape {
  bool legal = false;
  int bytes = 0;   // bytes that change, at the address
  int sent = 0;    // bytes the requester sends
  int base = 0;    // line offset of the first byte sent
  int target = 0;  // line offset of the bytes that change
  int swap_at = 0;
};
AtomicShape atomic_shape(int op, int size, int offset);
// Apply an atomic to a line. ret gets the old value at the target bytes and zero elsewhere
bool atomic_apply(int op, int atomic_op, int size, int offset, const LineData& operand, LineData& line,
                  LineData& ret);

std::vector<SnpAnswer> legal_snoop_answers(int op, LineState st, bool ret_to_src);

// Caching (RN-F) or I/O (RN-I) requester
class Requester {
 public:
  Requester(Env& env, int index, bool caching, uint32_t node_id, uint64_t seed);

  void cycle();
  void on_rsp(const RspFlit& f);
  void on_dat(const DatFlit& f);
  void on_snp(const SnpFlit& f);
  void reset();

  // Start one request; returns the TxnID or -1
  int issue(int op, uint64_t line, bool exp_comp_ack, int qos_class, bool expect_error = false,
            uint64_t addr_override = 0);
  void store(uint64_t line, bool full);
  // Store new random bytes under the mask. From UCE a partial mask leads to UDP.
  void store_mask(uint64_t line, uint64_t mask);
  void set_write_poison(int txn_id, uint8_t poison);
  void set_write_data(int txn_id, const LineData& data, uint64_t mask);
  // An atomic whose inputs are poisoned completes with DERR
  void set_want_derr(int txn_id);
  // A read whose outcome is open between normal data and the error flow, as in a race with an absorb clear
  void set_maybe_error(int txn_id);
  // A write that the slice will drop: its data is sent but not given to the reference model
  void mark_dropped(int txn_id);
  const Txn* txn(int txn_id) const;
  bool busy(uint64_t line) const { return busy_lines_.count(line) != 0 || pull_lines_.count(line) != 0; }
  int pending_op(uint64_t line) const;
  int outstanding() const { return (int)(txns_.size() + dvm_txns_.size()); }
  LineState state_of(uint64_t line) const;
  const std::map<uint64_t, CacheLine>& cache() const { return cache_; }
  std::map<uint64_t, CacheLine>& cache() { return cache_; }

  int index;
  bool caching;
  uint32_t node_id;
  bool random_traffic = false;
  int qos_class = 0;
  int max_outstanding = -1;  // -1: the configuration's
  std::vector<uint64_t> footprint;  // lines of its own for random traffic, empty: the configuration's
  uint64_t completed = 0, retried = 0, snoops = 0, crossing_cb = 0, crossing_cu = 0;
  // Longest wait of a retried request, in PCrdGrants from its RetryAck to the grant that answers it
  uint64_t max_grant_wait = 0;
  uint64_t max_grant_wait_ahead = 0;  // credits owed ahead of that request
  uint64_t max_credits_owed = 0;  // most retried requests of this requester waiting for credits at once
  std::map<int, uint64_t> op_count;
  // CompAcks and write data not yet delivered to the slice, by line
  std::map<uint64_t, int> acks_in_flight;

  // Test hooks: a snoop the test answers itself, the answer and its delay, write-data and REQ delays,
  // and inbound RSP flits held back for some cycles (-1 or 0 keeps the model's choice)
  std::function<bool(const SnpFlit&)> snoop_override;
  std::function<int(const SnpFlit&, const std::vector<SnpAnswer>&)> snoop_pick;
  std::function<int(const SnpFlit&)> snoop_delay;
  std::function<void(const SnpFlit&, const SnpAnswer&, uint64_t at)> snoop_answered;
  std::function<int(const Txn&)> wdata_delay;
  std::function<int(const Txn&)> req_delay;
  // CompAck delay of a transaction in cycles (-1 keeps the model's choice), and the release of held CompAcks
  std::function<int(const Txn&)> comp_ack_delay;
  void release_comp_acks(uint64_t line);
  // Send now the delayed snoop answers for a line
  void release_snoop_answers(uint64_t line);
  void discard_comp_acks(uint64_t line);
  // Forget a transaction that the slice will never complete
  void abandon(int txn_id);
  std::function<int(const RspFlit&)> rsp_hold;
  // Inbound RSP flits that the test takes itself (true: the model never sees the flit)
  std::function<bool(const RspFlit&)> rsp_take;
  // An atomic sends only its operand beat, also after CompDBIDResp
  bool atomic_single_beat = false;
  int stash_nid = -1;  // stash target of the next request, -1 for none
  bool stash_nid_valid = true;  // stash_nid_valid of the next request when stash_nid is set
  // Stash target: 1 pulls, 0 refuses, -1 leaves the choice to the model. A target that must refuse refuses.
  std::function<int(const SnpFlit&)> stash_choice;
  // Called when a pulled line has been installed
  std::function<void(uint64_t line, int resp, const LineData& data)> on_pull;
  std::function<void(const DatFlit&)> dat_seen;  // every inbound DAT flit, before the model takes it
  bool stash_busy() const { return !pulls_.empty(); }
  uint64_t stash_snoops = 0, stash_pulls = 0, stash_refusals = 0;
  // Issue a stash request. A negative target picks a random one, valid or not.
  int issue_stash(int op, uint64_t line, int target, bool exp_comp_ack, bool target_valid = true);
  uint64_t early_grants = 0;
  ReqExtras next;  // exclusive and atomic fields of the next request, cleared by issue
  // Called for every transaction as it completes
  std::function<void(const Txn&)> on_done;
  uint64_t excl_pass = 0, excl_fail = 0, atomics_done = 0, direct_fills = 0, fwd_sent = 0;
  // Exclusive store that follows an exclusive load, per logical processor
  struct Monitor {
    bool busy = false;
    bool store_due = false;
    uint64_t line = 0;
    uint64_t due = 0;
    int retries = 0;
  };
  Monitor lp[2];
  // Issue an exclusive request or an atomic
  int issue_excl(int op, uint64_t line, int lpid, bool exp_comp_ack);
  int issue_atomic(int op, uint64_t line, int offset, int size, int atomic_op, const LineData& operand);

  // DVM: settings, one answer override, and hooks called when both parts of an operation have arrived and
  // when a DVMOp of this model completes
  DvmSettings dvm;
  DvmAnswerOverride dvm_override;
  std::function<void(const DvmRx&)> on_dvm_op;
  std::function<void(const DvmTxn&)> on_dvm_done;
  // Issue a DVMOp; part1 bits 2:0 are replaced by the type. Returns the TxnID or -1.
  int issue_dvm(int type, uint64_t part1, uint64_t part2, uint8_t poison = 0, bool hold_data = false,
                bool exp_comp_ack = false);
  void send_dvm_data(int txn_id);
  const DvmTxn* dvm_txn(int txn_id) const;
  int dvm_outstanding() const { return (int)dvm_txns_.size(); }
  // Operations received and not yet answered
  int dvm_unanswered() const;
  bool dvm_may_send() const;
  uint64_t dvm_issued = 0, dvm_completed = 0, dvm_received = 0, dvm_answered = 0, dvm_retried = 0, dvm_held = 0;

 private:
  void random_request();
  void finish(Txn& t);
  void send_req(Txn& t);
  void send_comp_ack(Txn& t);
  void send_wdata(Txn& t);
  void answer_snoop(const SnpFlit& f);
  void answer_fwd(const SnpFlit& f);
  void check_stash_snoop(const SnpFlit& f);
  void answer_stash(const SnpFlit& f);
  bool take_pull(const DatFlit& f);
  int random_stash_target(bool* valid_flag);
  void random_exclusive(uint64_t line);
  void random_atomic(uint64_t line);
  void exclusive_store(int lpid);
  void excl_outcome(Txn& t, bool pass);
  void complete_atomic(Txn& t);
  int pick_weighted(const std::vector<int>& ops);
  int alloc_txn_id();
  int pending_allocs() const;

  Env& env_;
  Rng rng_;
  std::map<int, Txn> txns_;
  std::set<uint64_t> busy_lines_;
  std::map<uint64_t, CacheLine> cache_;
  int credits_[4] = {0, 0, 0, 0};
  std::deque<int> credit_wait_[4];
  struct Delayed {
    uint64_t at;
    int chan;
    Bits flit;
    uint64_t line;
    bool is_ack;
    bool mesh = false;
  };
  std::deque<Delayed> delayed_;
  std::deque<std::pair<uint64_t, RspFlit>> held_rsp_;
  void take_rsp(const RspFlit& f);
  // Data pulls by tracker entry, and their lines
  struct Pull {
    uint64_t line = 0;
    int snp_op = 0;
    uint64_t at = 0;
    bool beat_seen[2] = {false, false};
    int resp = -1;
    int err = 0;
    uint8_t poison = 0;
    LineData data;
  };
  std::map<int, Pull> pulls_;
  std::set<uint64_t> pull_lines_;

  // DVM state
  void dvm_snoop(const SnpFlit& f);
  void dvm_cycle();
  void random_dvm();
  void send_dvm_req(DvmTxn& t);
  void send_dvm_beat(DvmTxn& t);
  void dvm_rsp(DvmTxn& t, const RspFlit& f);
  void answer_dvm(DvmRx& rx);
  bool sync_held(const DvmRx& rx) const;
  std::map<int, DvmTxn> dvm_txns_;
  std::deque<DvmRx> dvm_rx_;
  std::deque<int> dvm_wait_;
  int dvm_credits_ = 0;
  bool dvm_sync_due_ = false;
  uint64_t dvm_rx_count_ = 0;
  uint64_t serial_ = 0;
};

// Memory node (SN-F)
class Memory {
 public:
  Memory(Env& env, uint64_t seed);
  void cycle();
  void on_req(const ReqFlit& f);
  void on_dat(const DatFlit& f);
  void reset();
  LineData& line(uint64_t l);
  uint8_t& poison(uint64_t l) { return poison_[l]; }
  bool idle() const { return ops_.empty(); }
  uint64_t reads = 0, writes = 0, poisoned_writes = 0;
  // Called for every write request, when it arrives
  std::function<void(uint64_t line, bool full)> on_write;
  // Test hooks: a read is answered only once read_gate allows it, and on_read may change its two beats
  std::function<bool(uint64_t line, uint32_t txn)> read_gate;
  std::function<void(uint64_t line, uint32_t txn, DatFlit* beats)> on_read;
  // RespErr of the completion of a write to the line
  std::function<int(uint64_t line)> write_resp_err;
  // A DMT read whose ReadReceipt the test drops
  std::function<bool(uint64_t line, uint32_t txn)> drop_receipt;
  uint64_t dmt_reads = 0, dwt_writes = 0, receipts_dropped = 0;

 private:
  struct Op {
    bool write;
    uint64_t line;
    uint32_t txn_id;
    uint32_t src;
    int dbid;
    uint64_t ready;
    bool full;
    int state;  // 0 waiting, 1 dbid sent, 2 data in, 3 comp pending
    bool got[2];
    bool comp_sent;
    bool done_for_order;
    bool direct;
    uint32_t return_nid;
    uint32_t return_txn_id;
  };
  Env& env_;
  Rng rng_;
  std::map<uint64_t, LineData> store_;
  std::map<uint64_t, uint8_t> poison_;
  std::vector<Op> ops_;
  std::set<int> dbids_;
};

// Transaction-level reference model
class RefModel {
 public:
  explicit RefModel(Env& env);
  void reset_from_memory();

  // Golden line value
  struct Snapshot {
    uint64_t cycle;
    LineData data;
    uint64_t unknown;
  };
  struct Overlay {
    LineData data;
    uint64_t mask;
  };
  struct SnoopRec {
    uint64_t cycle;
    uint32_t txn;
    int op;
    int rn;
    bool data;
    uint8_t resp;
    uint64_t mask;   // bytes the data enables, all of them unless SnpRespDataPtl
    uint8_t poison;  // one bit per granule of the line
  };
  struct LineRef {
    LineData base;
    uint64_t unknown = 0;
    std::vector<Overlay> overlays;
    std::deque<Snapshot> history;
    std::vector<SnoopRec> snoops;
  };

  void store(int rn, uint64_t line, const LineData& data, uint64_t mask);
  void write_unique_data(uint64_t line, const LineData& data, uint64_t mask);
  void close_overlays(uint64_t line);
  void make_invalid_done(uint64_t line);
  void snoop_answer(uint64_t line, uint32_t txn, int op, int rn, bool data, uint8_t resp, uint64_t mask = ~0ull,
                    uint8_t poison = 0);

  // Line completed from partial snoop data: a granule is poisoned when any source of its bytes is, and
  // RespErr is the worse of the two sources'
  static uint8_t completed_poison(uint64_t snoop_mask, uint8_t snoop_poison, uint8_t home_poison);
  static int worse_err(int a, int b);
  // Expected CompData of a read that completes a partial owner's bytes with the home line
  struct PartialFill {
    LineData data;
    uint8_t poison;
    int resp_err;
  };
  PartialFill partial_fill(uint64_t line, uint64_t snoop_mask, uint8_t snoop_poison, int snoop_err,
                           uint8_t home_poison, int home_err);
  PartialFill partial_fill(uint64_t line, uint64_t snoop_mask, uint8_t snoop_poison, int snoop_err,
                           uint8_t home_poison, int home_err_beat0, int home_err_beat1);

  // Completion checks
  void check_read(int rn, const Txn& t, const char* who);

  // A containment pass after a watchdog expiry degrades the line's SF set and fences its SLC set. A read there
  // snoops every RN-F but the requester, and one that finds no cached copy gets DERR with every granule poisoned.
  void contain(uint64_t line);
  void clear_containment();
  bool fenced(uint64_t line) const;
  void check_contained_read(int rn, bool caching, const Txn& t, const char* who);
  uint64_t contained_reads = 0, fenced_misses = 0;
  void check_comp(int rn, const Txn& t, int resp);

  // Exclusive monitor, 64 slots of {RN-F index, lpid[0]}, in the slice's order
  void monitor_excl_read(int rn, int lpid, uint64_t line);
  bool monitor_excl_store(int rn, int lpid, uint64_t line);
  void monitor_clear(uint64_t line);
  // A read granted UC or UD empties every slot holding the line but the requester's own
  void monitor_unique_grant(int rn, int lpid, uint64_t line);
  int64_t monitor_slot(int rn, int lpid) const { return slots_[(rn & 31) << 1 | (lpid & 1)]; }
  uint64_t monitor_ops = 0;

  // Atomic result against the line value at the slice
  void check_atomic(const char* who, int rn, const Txn& t, const LineData& operand, const LineData* returned);
  uint64_t atomics = 0;

  // A cache filled by a direct transfer, which the SF lists only after the result pass
  void direct_fill(uint64_t line, int rn);

  // Stash requests with a valid target, each waiting for its one stash snoop
  struct StashReq {
    uint32_t src;
    int txn;
    int op;
    uint64_t line;
    uint32_t target;
    uint64_t issued;
    int dbid;  // stash writes: the DBID of CompDBIDResp, which the stash snoop carries as its TxnID
  };
  bool stash_target_valid(uint32_t src, uint32_t stash_nid, bool stash_valid) const;
  void stash_request(uint32_t src, int txn, int op, uint64_t line, uint32_t stash_nid, bool stash_valid);
  void stash_dbid(uint32_t src, int txn, int dbid);
  // A stash snoop reached RN-F rn; returns the request it serves, or nullptr after a failure
  const StashReq* stash_snoop(int rn, const SnpFlit& f);
  // A pulled line arrived at its target
  void check_stash_fill(int rn, uint64_t line, int snp_op, int resp, const LineData& data, uint8_t poison);
  void stash_final_check();
  bool stash_pending(uint64_t line) const;
  std::vector<StashReq> stash_waiting;
  StashReq stash_last{};
  uint64_t stash_requests = 0, stash_valid_requests = 0, stash_snoops = 0, stash_fills = 0;

  // Per-cycle invariants
  void check_invariants();
  void final_check();

  LineRef& ref(uint64_t line);
  LineData current(uint64_t line);
  bool lists_line(uint64_t line, int rn) {
    int st = 0, owner = 0;
    return sf_lists(line, rn, &st, &owner);
  }
  std::vector<uint64_t> lines() const;
  uint64_t sf_checks = 0, grants = 0;

 private:
  void snapshot(uint64_t line);
  bool sf_lists(uint64_t line, int rn, int* state, int* owner);
  Env& env_;
  std::map<uint64_t, LineRef> lines_;
  int64_t slots_[64];
  std::map<std::pair<uint64_t, int>, uint64_t> direct_fills_;
  std::set<uint64_t> fenced_sets_;
  std::set<uint64_t> degraded_sets_;
};

// APB4 requester
class Apb {
 public:
  struct Access {
    bool write;
    uint32_t addr;
    uint32_t data;
    uint32_t poll_mask;  // read: repeat until (rdata & mask) == data
    bool expect_err;
    bool once;  // read: compare once instead of polling
    uint32_t* dest = nullptr;  // read: where the data goes
    uint32_t strb = 0xf;
    int* err_dest = nullptr;  // write: where PSLVERR goes, in place of the check
  };
  void push_write(uint32_t addr, uint32_t data, bool expect_err = false) {
    queue.push_back({true, addr, data, 0, expect_err, false});
  }
  void push_poll(uint32_t addr, uint32_t mask, uint32_t value) {
    queue.push_back({false, addr, value, mask, false, false});
  }
  void push_check(uint32_t addr, uint32_t mask, uint32_t value) {
    queue.push_back({false, addr, value, mask, false, true});
  }
  void push_read(uint32_t addr, uint32_t* dest) { queue.push_back({false, addr, 0, 0, false, false, dest}); }
  void push_write_strb(uint32_t addr, uint32_t data, uint32_t strb, bool expect_err = false) {
    queue.push_back({true, addr, data, 0, expect_err, false, nullptr, strb});
  }
  // Write that either outcome may answer; PSLVERR is stored in err
  void push_write_any(uint32_t addr, uint32_t data, int* err) {
    queue.push_back({true, addr, data, 0, false, false, nullptr, 0xf, err});
  }
  bool idle() const { return queue.empty() && phase == 0; }
  std::deque<Access> queue;
  int phase = 0;  // 0 idle, 1 setup, 2 access
  uint64_t polls = 0;
};

// Test program: called once per cycle, returns true when finished
struct Test {
  virtual ~Test() = default;
  virtual void configure(Config& cfg) = 0;
  virtual void start(Env&) {}
  virtual bool step(Env& env) = 0;
  virtual void report(Env&) {}
  // Called when a read completes at a requester, after the models' own checks
  virtual void read_done(Env&, Requester&, const Txn&) {}
  // Set the traffic length in cycles, returning false where the test has none
  virtual bool set_cycles(uint64_t) { return false; }
  std::string name;
};

std::unique_ptr<Test> make_test(const std::string& name);
std::vector<std::string> test_names();

// Tests that other files add to the list
using TestMaker = std::function<std::unique_ptr<Test>()>;
std::map<std::string, TestMaker>& test_registry();
struct TestRegistration {
  TestRegistration(const std::string& name, TestMaker make) { test_registry()[name] = std::move(make); }
};

// Line data every model starts from
LineData initial_line(uint64_t seed, uint64_t line);

class Dut;

class Env {
 public:
  explicit Env(Config cfg);
  ~Env();

  // Run the test to completion; returns 0 on PASS
  int run(Test& test);

  // Queue a flit toward the slice, with parity bits to invert on the wire
  void send(Chan ch, const Bits& payload, uint32_t par_xor = 0);
  // Send a flit from one model to another past the slice (DCT, DMT and DWT)
  void mesh_send(Chan ch, const Bits& payload);

  // Reset the slice and every model for the given number of cycles
  void request_reset(int cycles);

  // Cycle helpers for tests
  bool quiesced() const;
  uint64_t idle_cycles() const { return idle_cycles_; }
  void start_config();  // register programming through APB
  bool config_done() const { return cfg_done_; }
  bool in_reset() const { return reset_left_ > 0; }
  bool req_credit_seen() const { return req_credit_seen_; }
  uint64_t first_req_credit_cycle() const { return first_req_credit_; }
  // Cycle of the first credit on an inbound channel since reset ended, 0 if none
  uint64_t first_credit_cycle(int ch) const { return first_credit_[ch]; }
  bool apb_ready() const;
  uint64_t req_sent_cycle(size_t i) const { return i < req_sent_cycles_.size() ? req_sent_cycles_[i] : 0; }
  // Cycle in which link RX sampled the last REQ flit with this source and TxnID, 0 if none
  uint64_t req_sample_cycle(uint32_t src, uint32_t txn) const {
    auto it = req_sampled_.find(src << 8 | txn);
    return it == req_sampled_.end() ? 0 : it->second;
  }

  // SF observation
  bool sf_lookup(uint64_t line, uint32_t* presence, int* state, int* owner) const;
  bool vb_lists(uint64_t line, int rn) const;
  // Valid victim-buffer entries, a bit each
  uint32_t vb_valid() const { return vb_valid_; }
  int vb_live() const;

  // Stall counters, read from the probe bound into the top level
  std::vector<uint64_t> perf_counts();

  Requester* requester_by_node(uint32_t nid);
  uint64_t line_addr(uint64_t line) const { return line << 6; }
  bool mapped(uint64_t addr) const;
  bool irq() const;
  uint64_t out_flits(int ch) const { return out_[ch].received; }
  // Credits that the slice holds on an outbound channel
  int out_credits(int ch) const { return out_[ch].held_by_slice; }
  size_t in_queued(int ch) const { return in_[ch].queue.size(); }
  Test* test() const { return test_; }
  void note_progress() { last_progress_ = now; }
  void count_grant() { grants_total++; }

  Config cfg;
  Rng rng;
  uint64_t now = 0;
  std::vector<std::unique_ptr<Requester>> rnf;
  std::vector<std::unique_ptr<Requester>> rni;
  std::vector<std::unique_ptr<Requester>> foreign;  // node IDs outside both ranges
  std::unique_ptr<Memory> mem;
  std::unique_ptr<RefModel> refm;
  std::unique_ptr<DvmRef> dvm;
  Apb apb;
  uint64_t grants_total = 0;
  uint64_t retry_acks = 0;
  // Retried requests whose credit came later than the grant bound allows, and retried requests measured
  uint64_t grant_bound_misses = 0;
  uint64_t grant_waits = 0;
  uint64_t sf_max_set_lines = 0;
  std::map<std::string, uint64_t> counters;
  // SF sets left out of the exactness check (sets that may be degraded)
  std::set<uint64_t> sf_exempt_sets;
  // Outbound channels, a bit each, on which the partner returns no credit until the bit is cleared
  uint32_t credit_hold = 0;
  // Parity bits to invert on a flit that a model sends toward the slice
  std::function<uint32_t(Chan ch, const Bits& payload)> corrupt_in;

  // Arrays behind the macro ports
  std::vector<std::unique_ptr<SramArray>> sf, slct, slcd, db;
  std::unique_ptr<SramArray> sfp, slcp;

 private:
  void build_models();
  void drive_inputs();
  void sample_outputs();
  void sram_cycle();
  void link_cycle();
  void apb_cycle();
  void reset_models();
  void progress_line();
  void mesh_cycle();
  struct MeshFlit {
    uint64_t at;
    Chan ch;
    Bits payload;
  };
  std::deque<MeshFlit> mesh_;

  std::unique_ptr<Dut> dut_;
  Test* test_ = nullptr;
  InLink in_[CH_COUNT];
  OutLink out_[CH_COUNT];
  uint64_t last_progress_ = 0;
  uint64_t idle_cycles_ = 0;
  int reset_left_ = 0;
  bool cfg_done_ = false;
  bool cfg_started_ = false;
  bool req_credit_seen_ = false;
  uint64_t first_req_credit_ = 0;
  uint64_t first_credit_[CH_COUNT] = {};
  std::vector<uint64_t> req_sent_cycles_;
  std::map<uint32_t, uint64_t> req_sampled_;
  // SRAM read pipelines
  std::vector<Bits> sf_rdata_, slct_rdata_, slcd_rdata_, db_rdata_;
  Bits sfp_rdata_, slcp_rdata_;
  struct SlcdRead {
    uint64_t at;
    int bank;
    Bits data;
  };
  std::deque<SlcdRead> slcd_pipe_;
  std::vector<uint64_t> slcd_last_access_;
  int reset_seen_ = 0;
  uint32_t vb_valid_ = 0;
  uint64_t vb_addr_[VB_ENTRIES] = {};
  uint32_t vb_presence_[VB_ENTRIES] = {};
};

// CleanInvalid of every line the reference model knows, from one requester that holds none of them.
// Memory may be older than a dirty SLC copy, so a test runs this before it compares memory with the reference.
class LineCleaner {
 public:
  void start(Env& env, std::vector<uint64_t> lines);
  void start_all(Env& env);
  bool step(Env& env);  // true once every line is clean and the slice is quiet
  uint64_t issued = 0;

 private:
  std::deque<uint64_t> todo_;
  Requester* by_ = nullptr;
  uint64_t quiet_since_ = 0;
};

// Test step that cleans the given lines, or every line the reference model knows
std::function<bool(Env&)> clean_step(std::vector<uint64_t> lines = {});

// Register programming from the register header
void program_registers(Env& env);
void program_drain(Env& env, bool on);
void check_error_records(Env& env, uint32_t expect_valid);
void check_request_record(Env& env, uint64_t addr, uint32_t src, uint32_t txn, uint32_t opcode, uint32_t cause);
void refused_mode_write(Env& env);
uint32_t err_source_req();

// DVM registers: the mode write through the drain handshake (which also updates the configuration), a mode
// write outside the drained state that must be refused, the DVM error record, and the DVM idle flag
void program_dvm(Env& env, bool en, uint32_t rnf_mask, uint32_t rnd_mask);
void refused_dvm_write(Env& env);
void check_dvm_record(Env& env, uint32_t cause, bool check_addr, uint64_t addr, uint32_t info_mask, uint32_t info);
void check_dvm_idle(Env& env, bool idle);
uint32_t err_source_dvm();

}  // namespace ehn
