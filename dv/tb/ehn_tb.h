// Slice testbench common types
#pragma once

#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

namespace ehn {

// Sizes of the package
constexpr int ADDR_W = 48;
constexpr int LINE_BYTES = 64;
constexpr int BEAT_BYTES = 32;
constexpr int NODE_ID_W = 7;
constexpr int NUM_RNF = 32;
constexpr int NUM_RNI = 16;
constexpr int WAYS = 16;
constexpr int TAG_BANKS = 4;
constexpr int SLC_DATA_BANKS = 4;
constexpr int VB_ENTRIES = 8;
constexpr int TRK_ENTRIES = 64;
constexpr int LINK_CREDITS = 16;
constexpr int LINE_ADDR_W = 42;

constexpr int secded_check_w(int n) {
  int r = 2;
  while ((1 << (r - 1)) < (n + r)) r++;
  return r;
}

constexpr int SF_TAG_W = LINE_ADDR_W - 9;
constexpr int SF_ENTRY_W = 2 + SF_TAG_W + NUM_RNF + 5;
constexpr int SF_WAY_W = SF_ENTRY_W + secded_check_w(SF_ENTRY_W);
constexpr int SF_ROW_W = WAYS * SF_WAY_W;
constexpr int SLC_TAG_W = LINE_ADDR_W - 8;
constexpr int SLC_TAG_ENTRY_W = 1 + 1 + 8 + SLC_TAG_W;
constexpr int SLC_TAG_ROW_W = WAYS * (SLC_TAG_ENTRY_W + secded_check_w(SLC_TAG_ENTRY_W));
constexpr int PLRU_ROW_W = 15 + secded_check_w(15);
constexpr int SLC_DATA_ROW_W = 8 * 72;
constexpr int DB_META_W = 4 + 32;
constexpr int DB_ROW_W = 4 * 72 + DB_META_W + secded_check_w(DB_META_W);

constexpr int REQ_FLIT_W = 120;
constexpr int RSP_FLIT_W = 50;
constexpr int SNP_FLIT_W = 93;
constexpr int DAT_FLIT_W = 343;

// Opcodes
enum ReqOp : uint8_t {
  REQ_NOP = 0x00,
  REQ_READ_NO_SNP = 0x01,
  REQ_READ_ONCE = 0x02,
  REQ_READ_CLEAN = 0x03,
  REQ_READ_SHARED = 0x04,
  REQ_READ_NOT_SHARED_DIRTY = 0x05,
  REQ_READ_UNIQUE = 0x06,
  REQ_CLEAN_UNIQUE = 0x07,
  REQ_MAKE_UNIQUE = 0x08,
  REQ_EVICT = 0x09,
  REQ_WRITE_BACK_FULL = 0x0a,
  REQ_WRITE_BACK_PTL = 0x0b,
  REQ_WRITE_CLEAN_FULL = 0x0c,
  REQ_WRITE_EVICT_FULL = 0x0d,
  REQ_WRITE_UNIQUE_FULL = 0x0e,
  REQ_WRITE_UNIQUE_PTL = 0x0f,
  REQ_WRITE_NO_SNP_FULL = 0x10,
  REQ_WRITE_NO_SNP_PTL = 0x11,
  REQ_CLEAN_SHARED = 0x12,
  REQ_CLEAN_INVALID = 0x13,
  REQ_MAKE_INVALID = 0x14,
  REQ_WRITE_UNIQUE_PTL_STASH = 0x15,
  REQ_WRITE_UNIQUE_FULL_STASH = 0x16,
  REQ_STASH_ONCE_UNIQUE = 0x17,
  REQ_STASH_ONCE_SHARED = 0x18,
  REQ_ATOMIC_STORE = 0x19,
  REQ_ATOMIC_LOAD = 0x1a,
  REQ_ATOMIC_SWAP = 0x1b,
  REQ_ATOMIC_COMPARE = 0x1c,
  REQ_DVM_OP = 0x1d,
};

// Operations of AtomicStore and AtomicLoad
enum AtomicOp : uint8_t {
  ATOMIC_ADD = 0,
  ATOMIC_CLR = 1,
  ATOMIC_EOR = 2,
  ATOMIC_SET = 3,
  ATOMIC_SMAX = 4,
  ATOMIC_SMIN = 5,
  ATOMIC_UMAX = 6,
  ATOMIC_UMIN = 7,
};

enum RspOp : uint8_t {
  RSP_NOP = 0x0,
  RSP_COMP_ACK = 0x1,
  RSP_COMP = 0x2,
  RSP_COMP_DBID_RESP = 0x3,
  RSP_DBID_RESP = 0x4,
  RSP_RETRY_ACK = 0x5,
  RSP_PCRD_GRANT = 0x6,
  RSP_READ_RECEIPT = 0x7,
  RSP_SNP_RESP = 0x8,
  RSP_SNP_RESP_FWDED = 0x9,
};

enum SnpOp : uint8_t {
  SNP_NOP = 0x00,
  SNP_ONCE = 0x01,
  SNP_CLEAN = 0x02,
  SNP_SHARED = 0x03,
  SNP_NOT_SHARED_DIRTY = 0x04,
  SNP_UNIQUE = 0x05,
  SNP_CLEAN_SHARED = 0x06,
  SNP_CLEAN_INVALID = 0x07,
  SNP_MAKE_INVALID = 0x08,
  SNP_ONCE_FWD = 0x09,
  SNP_CLEAN_FWD = 0x0a,
  SNP_SHARED_FWD = 0x0b,
  SNP_NOT_SHARED_DIRTY_FWD = 0x0c,
  SNP_UNIQUE_FWD = 0x0d,
  SNP_UNIQUE_STASH = 0x0e,
  SNP_MAKE_INVALID_STASH = 0x0f,
  SNP_STASH_UNIQUE = 0x10,
  SNP_STASH_SHARED = 0x11,
  SNP_DVM_OP = 0x12,
};

enum DatOp : uint8_t {
  DAT_NOP = 0x0,
  DAT_COMP_DATA = 0x1,
  DAT_SNP_RESP_DATA = 0x2,
  DAT_SNP_RESP_DATA_PTL = 0x3,
  DAT_SNP_RESP_DATA_FWDED = 0x4,
  DAT_COPY_BACK_WR_DATA = 0x5,
  DAT_NON_COPY_BACK_WR_DATA = 0x6,
};

// Resp field: bit 2 PassDirty, bits 1:0 state
enum Resp : uint8_t {
  RESP_I = 0,
  RESP_SC = 1,
  RESP_UC = 2,
  RESP_SD = 3,
  RESP_I_PD = 4,
  RESP_SC_PD = 5,
  RESP_UD_PD = 6,
  RESP_SD_PD = 7,
};
constexpr uint8_t RESP_PD = 4;

enum RespErr : uint8_t { ERR_OK = 0, ERR_EXOK = 1, ERR_DERR = 2, ERR_NDERR = 3 };

enum SfState : uint8_t { SF_INVALID = 0, SF_SHARED = 1, SF_UNIQUE = 2, SF_OWNED = 3 };

// Requester cache states
enum LineState : uint8_t { LS_I, LS_SC, LS_SD, LS_UC, LS_UCE, LS_UD, LS_UDP };

const char* req_op_name(int op);
const char* rsp_op_name(int op);
const char* snp_op_name(int op);
const char* dat_op_name(int op);
const char* state_name(LineState s);
const char* resp_name(int resp);

inline bool is_unique(LineState s) { return s == LS_UC || s == LS_UCE || s == LS_UD || s == LS_UDP; }
inline bool is_dirty(LineState s) { return s == LS_SD || s == LS_UD || s == LS_UDP; }
inline bool is_copy_back(int op) {
  return op == REQ_WRITE_BACK_FULL || op == REQ_WRITE_BACK_PTL || op == REQ_WRITE_CLEAN_FULL ||
         op == REQ_WRITE_EVICT_FULL;
}
inline bool is_stash_write(int op) { return op == REQ_WRITE_UNIQUE_PTL_STASH || op == REQ_WRITE_UNIQUE_FULL_STASH; }
inline bool is_stash_once(int op) { return op == REQ_STASH_ONCE_UNIQUE || op == REQ_STASH_ONCE_SHARED; }
inline bool is_stash(int op) { return is_stash_write(op) || is_stash_once(op); }
inline bool is_stash_snoop(int op) { return op >= SNP_UNIQUE_STASH && op <= SNP_STASH_SHARED; }
// The stash writes are served as WriteUnique up to the stash snoop
inline bool is_write_unique(int op) {
  return op == REQ_WRITE_UNIQUE_FULL || op == REQ_WRITE_UNIQUE_PTL || op == REQ_WRITE_NO_SNP_FULL ||
         op == REQ_WRITE_NO_SNP_PTL || is_stash_write(op);
}
inline bool is_partial_write(int op) {
  return op == REQ_WRITE_UNIQUE_PTL || op == REQ_WRITE_NO_SNP_PTL || op == REQ_WRITE_BACK_PTL ||
         op == REQ_WRITE_UNIQUE_PTL_STASH;
}
inline bool is_read_op(int op) { return op >= REQ_READ_NO_SNP && op <= REQ_READ_UNIQUE; }
inline bool is_atomic(int op) { return op >= REQ_ATOMIC_STORE && op <= REQ_ATOMIC_COMPARE; }
inline bool has_wdata(int op) { return is_copy_back(op) || is_write_unique(op) || is_atomic(op); }
inline bool is_fwd_snoop(int op) { return op >= SNP_ONCE_FWD && op <= SNP_UNIQUE_FWD; }

// Snoop without forwarding that asks the same of the owner
inline int plain_snoop(int op) {
  switch (op) {
    case SNP_ONCE_FWD: return SNP_ONCE;
    case SNP_CLEAN_FWD: return SNP_CLEAN;
    case SNP_SHARED_FWD: return SNP_SHARED;
    case SNP_NOT_SHARED_DIRTY_FWD: return SNP_NOT_SHARED_DIRTY;
    case SNP_UNIQUE_FWD: return SNP_UNIQUE;
    default: return op;
  }
}

// Bit vector, bit 0 in the low bit of word 0
struct Bits {
  int width = 0;
  std::vector<uint64_t> w;

  Bits() = default;
  explicit Bits(int n) : width(n), w((n + 63) / 64 + 1, 0) {}

  uint64_t get(int lo, int n) const {
    if (n == 0) return 0;
    int wi = lo / 64, sh = lo % 64;
    uint64_t v = w[wi] >> sh;
    if (sh && sh + n > 64) v |= w[wi + 1] << (64 - sh);
    return n == 64 ? v : v & ((1ull << n) - 1);
  }

  void set(int lo, int n, uint64_t v) {
    if (n == 0) return;
    uint64_t mask = n == 64 ? ~0ull : ((1ull << n) - 1);
    v &= mask;
    int wi = lo / 64, sh = lo % 64;
    w[wi] = (w[wi] & ~(mask << sh)) | (v << sh);
    if (sh && sh + n > 64) {
      int hi = sh + n - 64;
      uint64_t hmask = (1ull << hi) - 1;
      w[wi + 1] = (w[wi + 1] & ~hmask) | (v >> (64 - sh));
    }
  }

  bool bit(int i) const { return (w[i / 64] >> (i % 64)) & 1; }
  void flip(int i) { w[i / 64] ^= 1ull << (i % 64); }

  // Copy n bits from src at slo to this at dlo
  void copy_from(int dlo, const Bits& src, int slo, int n) {
    for (int i = 0; i < n; i += 64) {
      int k = n - i < 64 ? n - i : 64;
      set(dlo + i, k, src.get(slo + i, k));
    }
  }

  bool operator==(const Bits& o) const {
    if (width != o.width) return false;
    for (int i = 0; i < width; i += 64) {
      int k = width - i < 64 ? width - i : 64;
      if (get(i, k) != o.get(i, k)) return false;
    }
    return true;
  }
};

// Walks a packed struct from its most significant field down
struct Packer {
  Bits& b;
  int pos;
  Packer(Bits& bits, int width) : b(bits), pos(width) {}
  void put(int n, uint64_t v) {
    pos -= n;
    b.set(pos, n, v);
  }
};

struct Unpacker {
  const Bits& b;
  int pos;
  Unpacker(const Bits& bits, int width) : b(bits), pos(width) {}
  uint64_t take(int n) {
    pos -= n;
    return b.get(pos, n);
  }
};

// Even parity per 64-bit chunk over the payload, placed above it
inline uint32_t chunk_parity(const Bits& payload, int width) {
  uint32_t par = 0;
  for (int c = 0; c * 64 < width; c++) {
    int n = width - c * 64 < 64 ? width - c * 64 : 64;
    if (__builtin_parityll(payload.get(c * 64, n))) par |= 1u << c;
  }
  return par;
}

inline int par_width(int width) { return (width + 63) / 64; }

inline Bits to_wire(const Bits& payload, int width) {
  Bits wire(width + par_width(width));
  wire.copy_from(0, payload, 0, width);
  wire.set(width, par_width(width), chunk_parity(payload, width));
  return wire;
}

// Flit fields
struct ReqFlit {
  uint32_t qos = 0, tgt_id = 0, src_id = 0, txn_id = 0, return_nid = 0, return_txn_id = 0;
  uint32_t stash_nid = 0, stash_nid_valid = 0, opcode = 0, size = 6;
  uint64_t addr = 0;
  uint32_t allow_retry = 1, pcrd_type = 0, excl = 0, lpid = 0, exp_comp_ack = 0, atomic_op = 0;

  Bits pack() const {
    Bits b(REQ_FLIT_W);
    Packer p(b, REQ_FLIT_W);
    p.put(4, qos);
    p.put(7, tgt_id);
    p.put(7, src_id);
    p.put(8, txn_id);
    p.put(7, return_nid);
    p.put(8, return_txn_id);
    p.put(7, stash_nid);
    p.put(1, stash_nid_valid);
    p.put(6, opcode);
    p.put(3, size);
    p.put(48, addr);
    p.put(1, allow_retry);
    p.put(3, pcrd_type);
    p.put(1, excl);
    p.put(5, lpid);
    p.put(1, exp_comp_ack);
    p.put(3, atomic_op);
    return b;
  }

  static ReqFlit unpack(const Bits& b) {
    ReqFlit f;
    Unpacker u(b, REQ_FLIT_W);
    f.qos = u.take(4);
    f.tgt_id = u.take(7);
    f.src_id = u.take(7);
    f.txn_id = u.take(8);
    f.return_nid = u.take(7);
    f.return_txn_id = u.take(8);
    f.stash_nid = u.take(7);
    f.stash_nid_valid = u.take(1);
    f.opcode = u.take(6);
    f.size = u.take(3);
    f.addr = u.take(48);
    f.allow_retry = u.take(1);
    f.pcrd_type = u.take(3);
    f.excl = u.take(1);
    f.lpid = u.take(5);
    f.exp_comp_ack = u.take(1);
    f.atomic_op = u.take(3);
    return f;
  }
};

struct RspFlit {
  uint32_t qos = 0, tgt_id = 0, src_id = 0, txn_id = 0, opcode = 0, resp_err = 0, resp = 0, fwd_state = 0;
  uint32_t data_pull = 0, dbid = 0, pcrd_type = 0;

  Bits pack() const {
    Bits b(RSP_FLIT_W);
    Packer p(b, RSP_FLIT_W);
    p.put(4, qos);
    p.put(7, tgt_id);
    p.put(7, src_id);
    p.put(8, txn_id);
    p.put(4, opcode);
    p.put(2, resp_err);
    p.put(3, resp);
    p.put(3, fwd_state);
    p.put(1, data_pull);
    p.put(8, dbid);
    p.put(3, pcrd_type);
    return b;
  }

  static RspFlit unpack(const Bits& b) {
    RspFlit f;
    Unpacker u(b, RSP_FLIT_W);
    f.qos = u.take(4);
    f.tgt_id = u.take(7);
    f.src_id = u.take(7);
    f.txn_id = u.take(8);
    f.opcode = u.take(4);
    f.resp_err = u.take(2);
    f.resp = u.take(3);
    f.fwd_state = u.take(3);
    f.data_pull = u.take(1);
    f.dbid = u.take(8);
    f.pcrd_type = u.take(3);
    return f;
  }
};

struct SnpFlit {
  uint32_t qos = 0, tgt_id = 0, src_id = 0, txn_id = 0, fwd_nid = 0, fwd_txn_id = 0, opcode = 0;
  uint64_t addr = 0;  // address bits 47:3
  uint32_t ret_to_src = 0, do_not_go_to_sd = 0;

  static SnpFlit unpack(const Bits& b) {
    SnpFlit f;
    Unpacker u(b, SNP_FLIT_W);
    f.qos = u.take(4);
    f.tgt_id = u.take(7);
    f.src_id = u.take(7);
    f.txn_id = u.take(8);
    f.fwd_nid = u.take(7);
    f.fwd_txn_id = u.take(8);
    f.opcode = u.take(5);
    f.addr = u.take(45);
    f.ret_to_src = u.take(1);
    f.do_not_go_to_sd = u.take(1);
    return f;
  }
};

struct DatFlit {
  uint32_t qos = 0, tgt_id = 0, src_id = 0, txn_id = 0, home_nid = 0, opcode = 0, resp_err = 0, resp = 0;
  uint32_t dbid = 0, data_id = 0, poison = 0, be = 0;
  uint8_t data[BEAT_BYTES] = {};

  Bits pack() const {
    Bits b(DAT_FLIT_W);
    Packer p(b, DAT_FLIT_W);
    p.put(4, qos);
    p.put(7, tgt_id);
    p.put(7, src_id);
    p.put(8, txn_id);
    p.put(7, home_nid);
    p.put(4, opcode);
    p.put(2, resp_err);
    p.put(3, resp);
    p.put(8, dbid);
    p.put(1, data_id);
    p.put(4, poison);
    p.put(32, be);
    for (int k = 3; k >= 0; k--) {
      uint64_t v;
      std::memcpy(&v, data + 8 * k, 8);
      p.put(64, v);
    }
    return b;
  }

  static DatFlit unpack(const Bits& b) {
    DatFlit f;
    Unpacker u(b, DAT_FLIT_W);
    f.qos = u.take(4);
    f.tgt_id = u.take(7);
    f.src_id = u.take(7);
    f.txn_id = u.take(8);
    f.home_nid = u.take(7);
    f.opcode = u.take(4);
    f.resp_err = u.take(2);
    f.resp = u.take(3);
    f.dbid = u.take(8);
    f.data_id = u.take(1);
    f.poison = u.take(4);
    f.be = u.take(32);
    for (int k = 3; k >= 0; k--) {
      uint64_t v = u.take(64);
      std::memcpy(f.data + 8 * k, &v, 8);
    }
    return f;
  }
};

// One line of data with a byte mask
struct LineData {
  uint8_t b[LINE_BYTES] = {};
  bool operator==(const LineData& o) const { return std::memcmp(b, o.b, LINE_BYTES) == 0; }
  bool operator!=(const LineData& o) const { return !(*this == o); }
};

std::string hex_line(const LineData& d);

// Byte mask of the granules set in a poison mask (one bit per 8 bytes)
inline uint64_t granule_bytes(uint32_t poison) {
  uint64_t m = 0;
  for (int g = 0; g < 8; g++)
    if (poison >> g & 1) m |= 0xffull << (8 * g);
  return m;
}

// Poison bits of the granules that hold at least one enabled byte
inline uint32_t granules_touched(uint64_t byte_mask) {
  uint32_t p = 0;
  for (int g = 0; g < 8; g++)
    if (byte_mask >> (8 * g) & 0xff) p |= 1u << g;
  return p;
}

// Channels of the mesh port
enum Chan { CH_REQ, CH_RSP, CH_SNP, CH_DAT, CH_COUNT };
const char* chan_name(int ch);

// Failure and log
struct Log {
  uint64_t cycle = 0;
  bool failed = false;
  std::string reason;
  bool verbose = false;
  std::string test;
};
extern Log g_log;

void fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void note(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void debug(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

// Random numbers for the models
struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed = 1) : gen(seed) {}
  uint64_t next() { return gen(); }
  uint32_t below(uint32_t n) { return n ? (uint32_t)(gen() % n) : 0; }
  int range(int lo, int hi) { return lo + (int)below((uint32_t)(hi - lo + 1)); }
  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(gen) < p; }
  bool one_in(uint32_t n) { return n && below(n) == 0; }
};

}  // namespace ehn
