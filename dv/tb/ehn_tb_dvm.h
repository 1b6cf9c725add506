// DVM models and checks
#pragma once

#include <functional>

#include "ehn_tb.h"

namespace ehn {

class Env;
struct Config;

constexpr uint32_t DVM_ID_BASE = 0x50;
constexpr uint32_t DVM_ID_COUNT = 8;
constexpr uint32_t PCRD_DVM = 4;
constexpr int DVM_PART_BITS = 44;
constexpr uint64_t DVM_PART_MASK = (1ull << DVM_PART_BITS) - 1;

enum DvmType { DVM_TLBI = 0, DVM_BPI = 1, DVM_PICI = 2, DVM_VICI = 3, DVM_SYNC = 4 };

inline bool is_dvm_id(uint32_t id) { return id >= DVM_ID_BASE && id < DVM_ID_BASE + DVM_ID_COUNT; }
inline int dvm_type_of(uint64_t part1) { return (int)(part1 & 7); }
const char* dvm_type_name(int type);

// DVM behaviour of one requester model
struct DvmSettings {
  // As a target: answer delay after part 2, in cycles
  int answer_min = 1;
  int answer_max = 40;
  bool silent = false;     // never answers
  bool hold_sync = false;  // a Sync answer waits for the requests this model had outstanding when the Sync came
  // As a requester, while random traffic runs
  double issue_prob = 0;
  int max_outstanding = 2;
  int sync_weight = 2;  // against TLBI 5, BPI 1, PICI 1 and VICI 1
  int data_delay_max = 6;
  double odd_enables = 0.2;  // chance of random byte enables on the beat, which the slice ignores
};

// Answer sent instead of SnpResp I with RespErr OK for one operation. Opcode 0 sends nothing, and the
// operation then counts as answered for the Sync rule.
struct DvmAnswerOverride {
  bool armed = false;
  int64_t match = -1;  // the n-th operation the target receives (from 0), -1 for the next one to be answered
  uint32_t opcode = RSP_SNP_RESP;
  uint32_t resp = RESP_I;
  uint32_t resp_err = ERR_OK;
};

// An operation as a target receives it
struct DvmRx {
  uint32_t txn = 0;
  uint32_t requester = 0;
  uint64_t part[2] = {0, 0};
  bool seen[2] = {false, false};
  uint64_t index = 0;
  uint64_t complete_at = 0;
  uint64_t due = 0;
  bool answered = false;
  uint64_t answered_at = 0;
  std::vector<uint64_t> hold_for;  // serials of own requests that a held Sync waits for
  bool is_sync() const { return dvm_type_of(part[0]) == DVM_SYNC; }
};

// A DVMOp of a requester model
struct DvmTxn {
  int id = 0;
  int type = 0;
  uint64_t part1 = 0, part2 = 0;
  uint32_t qos = 0;
  uint8_t poison = 0;  // poison bits of the beat, granule 0 in bit 0
  bool exp_comp_ack = false;  // sent with exp_comp_ack = 1, which makes it illegal
  uint64_t addr = 0;          // address field of the last REQ flit sent
  uint32_t home = 0;
  bool with_credit = false;
  int pcrd_type = 0;
  bool waiting_credit = false;
  int retries = 0;
  bool dbid_seen = false;
  int dbid = -1;
  bool hold_data = false;  // the test sends the beat with send_dvm_data, or never
  bool data_sent = false;
  uint64_t data_at = 0;
  bool comp_seen = false;
  int comp_err = -1;
  uint64_t first_issue = 0, issue = 0, dbid_at = 0, comp_at = 0;
};

// Reference model of the DVM node: acceptance order, IDs, broadcast, gather and completion
class DvmRef {
 public:
  explicit DvmRef(Env& env);
  void reset();

  // Inbound flits in the cycle link RX samples them, with the parity bits inverted on the wire
  void req_sampled(const ReqFlit& f, uint64_t at, uint32_t par_xor);
  void rsp_sampled(const RspFlit& f, uint64_t at, uint32_t par_xor);
  void dat_sampled(const DatFlit& f, uint64_t at, uint32_t par_xor);
  // A SnpDVMOp flit leaving the slice
  void snoop(const SnpFlit& f);

  // Events at a requester model
  void sent(uint32_t src, const DvmTxn& t);
  void dbid(uint32_t src, const DvmTxn& t, const RspFlit& f);
  void retry(uint32_t src, const DvmTxn& t, const RspFlit& f);
  void grant(uint32_t src);
  void comp(uint32_t src, const DvmTxn& t, const RspFlit& f);

  // Legality and roles under the DVM registers in the configuration
  bool legal(uint32_t src) const;
  bool participant(uint32_t nid) const;
  std::vector<uint32_t> targets_of(uint32_t src) const;

  void final_check();
  bool idle() const { return ops_.empty(); }
  void report() const;

  // Operations whose watchdog may expire are let off the order and answer checks, and a test that sends
  // stray answers or beats on purpose sets expect_strays
  bool expect_strays = false;
  // Test hooks: every SnpDVMOp flit in the cycle it leaves, and every answer and beat in the DVM range in the cycle
  // link RX samples it
  std::function<void(const SnpFlit&)> on_snoop;
  std::function<void(const RspFlit&, uint64_t at)> on_answer;
  std::function<void(const DatFlit&, uint64_t at)> on_beat;
  uint64_t sampled = 0, accepted = 0, completed = 0, broadcasts = 0, snoop_flits = 0, answers = 0, bad_answers = 0;
  uint64_t syncs = 0, retries = 0, grants = 0, strays = 0, illegal = 0, not_broadcast = 0, comp_errors = 0;
  uint64_t ids_checked = 0, max_live = 0;

 private:
  struct Target {
    uint8_t parts = 0;
    uint64_t first_at = 0;
    bool answered = false;
    uint64_t answer_at = 0;
  };
  struct Op {
    uint32_t src = 0, txn = 0;
    uint64_t seq = 0;
    uint64_t sampled_at = 0;
    uint32_t qos = 0;
    uint64_t part1 = 0, part2 = 0;
    int type = 0;
    bool legal = true;
    int state = 0;  // 0 waiting for DBIDResp or RetryAck, 1 retried, 2 accepted
    int dbid = -1;
    bool beat = false;
    uint64_t beat_at = 0;
    bool poisoned = false;
    std::map<uint32_t, Target> targets;
    int flits = 0;
    uint64_t first_flit_at = 0;
    bool bad_answer = false;
    bool broadcast() const { return legal && type <= DVM_SYNC && !poisoned; }
  };
  static uint32_t key(uint32_t src, uint32_t txn) { return src << 8 | txn; }
  bool may_expire(const Op& op) const;
  bool finished(const Op& op) const;
  bool all_answered(const Op& op, uint64_t before) const;
  void resolve_order();
  void stray(const char* what, uint32_t src, uint32_t txn);
  std::string describe(const Op& op) const;

  Env& env_;
  std::map<uint32_t, Op> ops_;
  std::map<uint32_t, uint32_t> by_id_;  // live ID to operation key
  struct Attempt {
    uint32_t key;
    uint64_t seq;
    int state;  // 0 open, 1 retried, 2 accepted
    int id;
  };
  std::deque<Attempt> order_;  // legal attempts in the order link RX sampled them
  void settle(const Op& op, int state);
  std::map<uint32_t, uint64_t> last_seq_;  // per target, the last operation it received
  std::map<uint32_t, std::set<uint32_t>> no_dbid_;  // per requester, DVMOps sent and not yet given DBIDResp
  // Per ID, the nodes whose answer or beat is still owed to a use of the slot that expired
  std::map<uint32_t, std::set<uint32_t>> owed_answers_, owed_beats_;
  uint64_t seq_ = 0;
  uint64_t max_broadcast_seq_ = 0;
  int last_id_ = -1;
};

}  // namespace ehn
