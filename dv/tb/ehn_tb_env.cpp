// Testbench environment around the verilated slice

#include "ehn_tb_env.h"

#include <cstdlib>
#include <type_traits>

#include "Vehn_top.h"
#include "Vehn_top__Dpi.h"
#include "verilated.h"

// Scope of the victim buffer observer, set when it starts
static svScope g_vb_scope = nullptr;

void ehn_tb_vb_register() { g_vb_scope = svGetScope(); }

// Scope of the stall counters, set when they start
static svScope g_perf_scope = nullptr;

void ehn_tb_perf_register() { g_perf_scope = svGetScope(); }

#ifdef EHN_TB_SLICE
// Scope of the SF RAM write observer, in the build whose RAMs are inside the design
static svScope g_sf_scope = nullptr;

void ehn_tb_sf_register() { g_sf_scope = svGetScope(); }
#endif

namespace ehn {

Log g_log;

std::map<std::string, TestMaker>& test_registry() {
  static std::map<std::string, TestMaker> registry;
  return registry;
}

void fail(const char* fmt, ...) {
  if (g_log.failed) return;
  char buf[4096];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  g_log.failed = true;
  g_log.reason = buf;
  printf("[%s] cycle %llu: ERROR: %s\n", g_log.test.c_str(), (unsigned long long)g_log.cycle, buf);
  fflush(stdout);
}

void note(const char* fmt, ...) {
  char buf[4096];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  printf("[%s] cycle %llu: %s\n", g_log.test.c_str(), (unsigned long long)g_log.cycle, buf);
  fflush(stdout);
}

void debug(const char* fmt, ...) {
  if (!g_log.verbose) return;
  char buf[4096];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  printf("  %llu: %s\n", (unsigned long long)g_log.cycle, buf);
}

std::string hex_line(const LineData& d) {
  std::string s;
  char b[4];
  for (int i = LINE_BYTES - 1; i >= 0; i--) {
    snprintf(b, sizeof b, "%02x", d.b[i]);
    s += b;
    if (i == 32) s += "_";
  }
  return s;
}

const char* req_op_name(int op) {
  static const char* n[] = {"Nop",           "ReadNoSnp",       "ReadOnce",          "ReadClean",
                            "ReadShared",    "ReadNotSharedDirty", "ReadUnique",     "CleanUnique",
                            "MakeUnique",    "Evict",           "WriteBackFull",     "WriteBackPtl",
                            "WriteCleanFull", "WriteEvictFull", "WriteUniqueFull",   "WriteUniquePtl",
                            "WriteNoSnpFull", "WriteNoSnpPtl",  "CleanShared",       "CleanInvalid",
                            "MakeInvalid",   "WriteUniquePtlStash", "WriteUniqueFullStash", "StashOnceUnique",
                            "StashOnceShared", "AtomicStore",   "AtomicLoad",        "AtomicSwap",
                            "AtomicCompare"};
  if (op == OP_STORE) return "store";
  if (op == OP_DROP) return "drop";
  return op >= 0 && op < 29 ? n[op] : "undefined";
}

const char* rsp_op_name(int op) {
  static const char* n[] = {"Nop",      "CompAck",   "Comp",        "CompDBIDResp", "DBIDResp",     "RetryAck",
                            "PCrdGrant", "ReadReceipt", "SnpResp",   "SnpRespFwded", "StashDone"};
  return op >= 0 && op < 11 ? n[op] : "undefined";
}

const char* snp_op_name(int op) {
  static const char* n[] = {"Nop",          "SnpOnce",           "SnpClean",           "SnpShared",
                            "SnpNotSharedDirty", "SnpUnique",    "SnpCleanShared",     "SnpCleanInvalid",
                            "SnpMakeInvalid", "SnpOnceFwd",     "SnpCleanFwd",        "SnpSharedFwd",
                            "SnpNotSharedDirtyFwd", "SnpUniqueFwd", "SnpUniqueStash", "SnpMakeInvalidStash",
                            "SnpStashUnique", "SnpStashShared"};
  return op >= 0 && op < 18 ? n[op] : "undefined";
}

const char* dat_op_name(int op) {
  static const char* n[] = {"Nop", "CompData", "SnpRespData", "SnpRespDataPtl", "SnpRespDataFwded",
                            "CopyBackWrData", "NonCopyBackWrData"};
  return op >= 0 && op < 7 ? n[op] : "undefined";
}

const char* state_name(LineState s) {
  static const char* n[] = {"I", "SC", "SD", "UC", "UCE", "UD", "UDP"};
  return n[s];
}

const char* resp_name(int r) {
  static const char* n[] = {"I", "SC", "UC", "SD", "I_PD", "SC_PD", "UD_PD", "SD_PD"};
  return r >= 0 && r < 8 ? n[r] : "none";
}

const char* chan_name(int ch) {
  static const char* n[] = {"REQ", "RSP", "SNP", "DAT"};
  return n[ch];
}

// Port conversion for every width the model uses
template <typename T>
static void port_to_bits(const T& p, Bits& b) {
  if constexpr (std::is_integral_v<T>) {
    b.set(0, b.width < 64 ? b.width : 64, (uint64_t)p);
  } else {
    for (size_t i = 0; i < p.size(); i++) {
      int lo = (int)i * 32;
      if (lo >= b.width) break;
      int n = b.width - lo < 32 ? b.width - lo : 32;
      b.set(lo, n, p[i]);
    }
  }
}

template <typename T>
static void bits_to_port(const Bits& b, T& p) {
  if constexpr (std::is_integral_v<T>) {
    p = (T)b.get(0, b.width < 64 ? b.width : 64);
  } else {
    for (size_t i = 0; i < p.size(); i++) {
      int lo = (int)i * 32;
      int n = b.width - lo < 32 ? b.width - lo : 32;
      p[i] = lo < b.width ? (uint32_t)b.get(lo, n) : 0;
    }
  }
}

class Dut {
 public:
  explicit Dut(const Config& cfg) {
    if (cfg.rand_init) {
      ctx.randReset(2);
      ctx.randSeed((int)(cfg.seed & 0x7fffffff));
    }
    top = std::make_unique<Vehn_top>(&ctx);
  }
  ~Dut() {
    top->final();
#if VM_COVERAGE
    // Write line and branch counts where the coverage run asks for them
    if (const char* file = getenv("EHN_COVERAGE_FILE")) ctx.coveragep()->write(file);
#endif
  }
  VerilatedContext ctx;
  std::unique_ptr<Vehn_top> top;
};

SramArray::SramArray(std::string n, int rows, int width, Rng& rng) : name(std::move(n)), width_(width) {
  rows_.reserve(rows);
  for (int r = 0; r < rows; r++) {
    Bits b(width);
    for (int i = 0; i < width; i += 64) b.set(i, width - i < 64 ? width - i : 64, rng.next());
    rows_.push_back(std::move(b));
  }
}

Bits SramArray::read(int row, Rng& rng, const Config& cfg) {
  reads++;
  if (on_read) on_read(row);
  Bits b = rows_[row];
  if (!flips_on) return b;
  if (cfg.flip2_in && rng.one_in(cfg.flip2_in)) {
    int a = (int)rng.below(width_), c;
    int lo = 0, n = width_;
    for (auto& w : words)
      if (a >= w.first && a < w.first + w.second) {
        lo = w.first;
        n = w.second;
      }
    do c = lo + (int)rng.below(n);
    while (c == a);
    b.flip(a);
    b.flip(c);
    flip_at[0] = a;
    flip_at[1] = c;
    flips2++;
    if (on_flip) on_flip(row, 2);
  } else if (cfg.flip1_in && rng.one_in(cfg.flip1_in)) {
    flip_at[0] = (int)rng.below(width_);
    flip_at[1] = -1;
    b.flip(flip_at[0]);
    flips1++;
    if (on_flip) on_flip(row, 1);
  }
  return b;
}

void SramArray::write(int row, const Bits& data) {
  writes++;
  rows_[row] = data;
  if (on_write) on_write(row, rows_[row]);
}

Env::Env(Config c) : cfg(std::move(c)), rng(cfg.seed) {
  dut_ = std::make_unique<Dut>(cfg);
  build_models();
}

Env::~Env() = default;

void Env::build_models() {
  Rng init(cfg.seed ^ 0x5a5a5a5aull);
  int sf_rows = cfg.sf_sets / 4, slct_rows = cfg.slc_sets / 4, slcd_rows = cfg.slc_sets * 4;
  for (int b = 0; b < TAG_BANKS; b++) {
    sf.push_back(std::make_unique<SramArray>("sf" + std::to_string(b), sf_rows, SF_ROW_W, init));
    slct.push_back(std::make_unique<SramArray>("slct" + std::to_string(b), slct_rows, SLC_TAG_ROW_W, init));
    slcd.push_back(std::make_unique<SramArray>("slcd" + std::to_string(b), slcd_rows, SLC_DATA_ROW_W, init));
  }
  for (int b = 0; b < 2; b++) db.push_back(std::make_unique<SramArray>("db" + std::to_string(b), 64, DB_ROW_W, init));
  sfp = std::make_unique<SramArray>("sfp", cfg.sf_sets, PLRU_ROW_W, init);
  slcp = std::make_unique<SramArray>("slcp", cfg.slc_sets, PLRU_ROW_W, init);
  sf_rdata_.assign(TAG_BANKS, Bits(SF_ROW_W));
  slct_rdata_.assign(TAG_BANKS, Bits(SLC_TAG_ROW_W));
  slcd_rdata_.assign(SLC_DATA_BANKS, Bits(SLC_DATA_ROW_W));
  db_rdata_.assign(2, Bits(DB_ROW_W));
  sfp_rdata_ = Bits(PLRU_ROW_W);
  slcp_rdata_ = Bits(PLRU_ROW_W);
  slcd_last_access_.assign(SLC_DATA_BANKS, 0);

  for (int i = 0; i < cfg.num_rnf; i++)
    rnf.push_back(std::make_unique<Requester>(*this, i, true, cfg.rnf_base + i, cfg.seed * 131 + i));
  for (int j = 0; j < cfg.num_rni; j++)
    rni.push_back(std::make_unique<Requester>(*this, j, false, cfg.rni_base + j, cfg.seed * 137 + 1000 + j));
  for (int i = 0; i < cfg.num_rnf; i++)
    rnf[i]->qos_class = i < (int)cfg.class_of_rn.size() ? cfg.class_of_rn[i] : 0;
  for (int j = 0; j < cfg.num_rni; j++)
    rni[j]->qos_class = cfg.num_rnf + j < (int)cfg.class_of_rn.size() ? cfg.class_of_rn[cfg.num_rnf + j] : 0;
  mem = std::make_unique<Memory>(*this, cfg.seed * 7 + 3);
  refm = std::make_unique<RefModel>(*this);
  dvm = std::make_unique<DvmRef>(*this);
  for (int ch = 0; ch < CH_COUNT; ch++) out_[ch].total = rng.range(cfg.tx_credits_min, cfg.tx_credits_max);
}

void Env::send(Chan ch, const Bits& payload, uint32_t par_xor) {
  in_[ch].queue.push_back(payload);
  in_[ch].par_xor.push_back(par_xor);
}

void Env::mesh_send(Chan ch, const Bits& payload) {
  mesh_.push_back({now + rng.below((uint32_t)cfg.mesh_delay_max + 1), ch, payload});
}

void Env::mesh_cycle() {
  for (auto it = mesh_.begin(); it != mesh_.end();) {
    if (it->at > now) {
      ++it;
      continue;
    }
    MeshFlit m = *it;
    it = mesh_.erase(it);
    if (m.ch == CH_DAT) {
      DatFlit f = DatFlit::unpack(m.payload);
      if (f.tgt_id == cfg.mem_nid) {
        mem->on_dat(f);
        continue;
      }
      Requester* r = requester_by_node(f.tgt_id);
      if (!r) {
        fail("DAT %s from node %u to unknown node %u", dat_op_name(f.opcode), f.src_id, f.tgt_id);
        continue;
      }
      r->on_dat(f);
    } else if (m.ch == CH_RSP) {
      RspFlit f = RspFlit::unpack(m.payload);
      Requester* r = requester_by_node(f.tgt_id);
      if (!r) {
        fail("RSP %s from node %u to unknown node %u", rsp_op_name(f.opcode), f.src_id, f.tgt_id);
        continue;
      }
      r->on_rsp(f);
    } else {
      fail("%s flit between models", chan_name(m.ch));
    }
  }
}

bool Env::irq() const { return dut_->top->o_err_irq; }

bool Env::mapped(uint64_t addr) const {
  uint64_t mask = ~((1ull << cfg.region_log2) - 1) & ((1ull << ADDR_W) - 1);
  return (addr & mask) == (cfg.region_base & mask);
}

Requester* Env::requester_by_node(uint32_t nid) {
  if (nid >= cfg.rnf_base && nid < cfg.rnf_base + (uint32_t)rnf.size()) return rnf[nid - cfg.rnf_base].get();
  if (nid >= cfg.rni_base && nid < cfg.rni_base + (uint32_t)rni.size()) return rni[nid - cfg.rni_base].get();
  for (auto& r : foreign)
    if (r->node_id == nid) return r.get();
  return nullptr;
}

void Env::request_reset(int cycles) { reset_left_ = cycles; }

bool Env::apb_ready() const { return dut_->top->o_pready; }

bool Env::sf_lookup(uint64_t line, uint32_t* presence, int* state, int* owner) const {
  int set_w = __builtin_ctz(cfg.sf_sets);
  uint64_t set = line & (cfg.sf_sets - 1);
  uint64_t tag = line >> set_w;
  const Bits& row = sf[set & 3]->peek((int)(set >> 2));
  bool found = false;
  for (int w = 0; w < WAYS; w++) {
    int lo = w * SF_WAY_W;
    uint32_t own = (uint32_t)row.get(lo, 5);
    uint32_t pres = (uint32_t)row.get(lo + 5, 32);
    uint64_t t = row.get(lo + 37, SF_TAG_W);
    int st = (int)row.get(lo + 37 + SF_TAG_W, 2);
    if (st == SF_INVALID || t != tag) continue;
    if (found) {
      fail("SF set %llu holds line %llx in two ways", (unsigned long long)set, (unsigned long long)line);
      return true;
    }
    found = true;
    *presence = pres;
    *state = st;
    *owner = (int)own;
  }
  return found;
}

void Env::start_config() {
  cfg_started_ = true;
  cfg_done_ = false;
  program_registers(*this);
}

void Env::reset_models() {
  for (auto& r : rnf) r->reset();
  for (auto& r : rni) r->reset();
  for (auto& r : foreign) r->reset();
  mem->reset();
  refm->reset_from_memory();
  dvm->reset();
  for (uint64_t l : cfg.footprint) refm->ref(l);
  for (int ch = 0; ch < CH_COUNT; ch++) {
    in_[ch] = InLink();
    int total = out_[ch].total;
    out_[ch] = OutLink();
    out_[ch].total = total;
    out_[ch].to_return = total;
  }
  apb.queue.clear();
  apb.phase = 0;
  cfg_done_ = false;
  cfg_started_ = false;
  req_credit_seen_ = false;
  for (uint64_t& c : first_credit_) c = 0;
  req_sent_cycles_.clear();
  req_sampled_.clear();
  slcd_pipe_.clear();
  vb_valid_ = 0;
  mesh_.clear();
}

bool Env::quiesced() const {
  for (auto& r : rnf)
    if (r->outstanding() || r->stash_busy()) return false;
  for (auto& r : rni)
    if (r->outstanding()) return false;
  for (int ch = 0; ch < CH_COUNT; ch++)
    if (!in_[ch].queue.empty()) return false;
  return mem->idle() && vb_valid_ == 0 && mesh_.empty();
}

bool Env::vb_lists(uint64_t line, int rn) const {
  for (int v = 0; v < VB_ENTRIES; v++)
    if ((vb_valid_ >> v & 1) && vb_addr_[v] == line && (vb_presence_[v] >> rn & 1)) return true;
  return false;
}

int Env::vb_live() const { return __builtin_popcount(vb_valid_); }

void Env::drive_inputs() {
  Vehn_top& t = *dut_->top;
  t.i_rst_n = reset_left_ > 0 ? 0 : 1;
  t.i_node_id = cfg.slice_nid;
  t.i_slice_idx = cfg.slice_idx;

  // Inbound flits
  t.i_rxreq_flitv = in_[CH_REQ].valid_next;
  t.i_rxrsp_flitv = in_[CH_RSP].valid_next;
  t.i_rxdat_flitv = in_[CH_DAT].valid_next;
  auto wire = [&](Chan ch, int width) {
    Bits w = to_wire(in_[ch].flit_next, width);
    w.set(width, par_width(width), w.get(width, par_width(width)) ^ in_[ch].par_xor_next);
    return w;
  };
  if (in_[CH_REQ].valid_next) bits_to_port(wire(CH_REQ, REQ_FLIT_W), t.i_rxreq_flit);
  if (in_[CH_RSP].valid_next) bits_to_port(wire(CH_RSP, RSP_FLIT_W), t.i_rxrsp_flit);
  if (in_[CH_DAT].valid_next) bits_to_port(wire(CH_DAT, DAT_FLIT_W), t.i_rxdat_flit);

  // Credits to the slice
  t.i_txreq_lcrdv = out_[CH_REQ].lcrdv_next;
  t.i_txrsp_lcrdv = out_[CH_RSP].lcrdv_next;
  t.i_txsnp_lcrdv = out_[CH_SNP].lcrdv_next;
  t.i_txdat_lcrdv = out_[CH_DAT].lcrdv_next;

  // APB
  if (apb.phase && !apb.queue.empty()) {
    const Apb::Access& a = apb.queue.front();
    t.i_psel = 1;
    t.i_penable = apb.phase == 2;
    t.i_pwrite = a.write;
    t.i_paddr = a.addr;
    t.i_pwdata = a.write ? a.data : 0;
    t.i_pstrb = a.write ? a.strb : 0;
    t.i_pprot = 0;
  } else {
    t.i_psel = 0;
    t.i_penable = 0;
    t.i_pwrite = 0;
  }

#ifndef EHN_TB_SLICE
  // RAM read data
  {
    Bits all(TAG_BANKS * SF_ROW_W);
    for (int b = 0; b < TAG_BANKS; b++) all.copy_from(b * SF_ROW_W, sf_rdata_[b], 0, SF_ROW_W);
    bits_to_port(all, t.i_sf_rdata);
  }
  {
    Bits all(TAG_BANKS * SLC_TAG_ROW_W);
    for (int b = 0; b < TAG_BANKS; b++) all.copy_from(b * SLC_TAG_ROW_W, slct_rdata_[b], 0, SLC_TAG_ROW_W);
    bits_to_port(all, t.i_slct_rdata);
  }
  {
    Bits all(SLC_DATA_BANKS * SLC_DATA_ROW_W);
    for (int b = 0; b < SLC_DATA_BANKS; b++) all.copy_from(b * SLC_DATA_ROW_W, slcd_rdata_[b], 0, SLC_DATA_ROW_W);
    bits_to_port(all, t.i_slcd_rdata);
  }
  {
    Bits all(2 * DB_ROW_W);
    for (int b = 0; b < 2; b++) all.copy_from(b * DB_ROW_W, db_rdata_[b], 0, DB_ROW_W);
    bits_to_port(all, t.i_db_rdata);
  }
  bits_to_port(sfp_rdata_, t.i_sfp_rdata);
  bits_to_port(slcp_rdata_, t.i_slcp_rdata);
#endif
}

void Env::sram_cycle() {
#ifdef EHN_TB_SLICE
  // Refuse bit flips, which need the SRAM models that this build leaves out
  if (cfg.flip1_in || cfg.flip2_in) {
    fail("bit flips need the SRAM models, and the RAMs of this build are inside the design");
    return;
  }

  // Keep the SF rows in step with the writes to the RAMs inside the design, for the exactness check
  if (!g_sf_scope) {
    fail("the SF RAM observer is not bound into the design");
    return;
  }
  svSetScope(g_sf_scope);
  for (int b = 0; b < TAG_BANKS; b++) {
    svBit write = 0;
    int row = 0;
    svBitVecVal data[(SF_ROW_W + 31) / 32] = {};
    ehn_tb_sf_write(b, &write, &row, data);
    if (!write) continue;
    Bits w(SF_ROW_W);
    for (int i = 0; i < SF_ROW_W; i += 32) w.set(i, SF_ROW_W - i < 32 ? SF_ROW_W - i : 32, data[i / 32]);
    sf[b]->write(row, w);
  }
#else
  Vehn_top& t = *dut_->top;
  bool in_reset = reset_left_ > 0;

  // SF and SLC tag banks: 1RW, 1-cycle read
  auto tag_banks = [&](std::vector<std::unique_ptr<SramArray>>& arr, std::vector<Bits>& rdata, uint32_t ce,
                       uint32_t we, uint64_t addr_all, int aw, const Bits& wdata_all, int row_w) {
    for (int b = 0; b < TAG_BANKS; b++) {
      if (!(ce >> b & 1)) continue;
      int row = (int)((addr_all >> (b * aw)) & ((1ull << aw) - 1));
      if (row >= arr[b]->rows()) {
        fail("%s: row %d out of range", arr[b]->name.c_str(), row);
        continue;
      }
      if (we >> b & 1) {
        Bits w(row_w);
        w.copy_from(0, wdata_all, b * row_w, row_w);
        arr[b]->write(row, w);
      } else {
        rdata[b] = arr[b]->read(row, rng, cfg);
      }
    }
  };

  int sf_aw = __builtin_ctz(cfg.sf_sets) - 2;
  int slct_aw = __builtin_ctz(cfg.slc_sets) - 2;
  int slcd_aw = slct_aw + 4;

  {
    uint32_t ce = t.o_sf_ce, we = t.o_sf_we;
    if (ce) {
      Bits wd(TAG_BANKS * SF_ROW_W);
      if (ce & we) port_to_bits(t.o_sf_wdata, wd);
      tag_banks(sf, sf_rdata_, ce, we, (uint64_t)t.o_sf_addr, sf_aw, wd, SF_ROW_W);
    }
    ce = t.o_slct_ce;
    we = t.o_slct_we;
    if (ce) {
      Bits wd(TAG_BANKS * SLC_TAG_ROW_W);
      if (ce & we) port_to_bits(t.o_slct_wdata, wd);
      tag_banks(slct, slct_rdata_, ce, we, (uint64_t)t.o_slct_addr, slct_aw, wd, SLC_TAG_ROW_W);
    }
  }

  // pLRU arrays: 1R1W, a read of the row being written returns the old contents
  if (t.o_sfp_re) {
    int row = t.o_sfp_raddr;
    if (row < cfg.sf_sets) sfp_rdata_ = sfp->read(row, rng, cfg);
  }
  if (t.o_sfp_we) {
    Bits w(PLRU_ROW_W);
    port_to_bits(t.o_sfp_wdata, w);
    if ((int)t.o_sfp_waddr < cfg.sf_sets) sfp->write(t.o_sfp_waddr, w);
  }
  if (t.o_slcp_re) {
    int row = t.o_slcp_raddr;
    if (row < cfg.slc_sets) slcp_rdata_ = slcp->read(row, rng, cfg);
  }
  if (t.o_slcp_we) {
    Bits w(PLRU_ROW_W);
    port_to_bits(t.o_slcp_wdata, w);
    if ((int)t.o_slcp_waddr < cfg.slc_sets) slcp->write(t.o_slcp_waddr, w);
  }

  // SLC data banks: 1RW, read data two cycles after the address
  while (!slcd_pipe_.empty() && slcd_pipe_.front().at <= now + 1) {
    slcd_rdata_[slcd_pipe_.front().bank] = slcd_pipe_.front().data;
    slcd_pipe_.pop_front();
  }
  uint32_t dce = t.o_slcd_ce, dwe = t.o_slcd_we;
  if (dce) {
    Bits wd(SLC_DATA_BANKS * SLC_DATA_ROW_W);
    if (dce & dwe) port_to_bits(t.o_slcd_wdata, wd);
    uint64_t addr_all = t.o_slcd_addr;
    for (int b = 0; b < SLC_DATA_BANKS; b++) {
      if (!(dce >> b & 1)) continue;
      if (slcd_last_access_[b] && now - slcd_last_access_[b] < 2 && !in_reset)
        fail("slcd%d: access in consecutive cycles", b);
      slcd_last_access_[b] = now;
      int row = (int)((addr_all >> (b * slcd_aw)) & ((1ull << slcd_aw) - 1));
      if (dwe >> b & 1) {
        Bits w(SLC_DATA_ROW_W);
        w.copy_from(0, wd, b * SLC_DATA_ROW_W, SLC_DATA_ROW_W);
        slcd[b]->write(row, w);
      } else {
        slcd_pipe_.push_back({now + 2, b, slcd[b]->read(row, rng, cfg)});
      }
    }
  }

  // Data buffer: 1R1W, 1-cycle read, old data on a same-row write
  uint32_t dre = t.o_db_re, dbwe = t.o_db_we;
  if (dre | dbwe) {
    Bits wd(2 * DB_ROW_W);
    if (dbwe) port_to_bits(t.o_db_wdata, wd);
    for (int b = 0; b < 2; b++) {
      if (dre >> b & 1) db_rdata_[b] = db[b]->read((t.o_db_raddr >> (6 * b)) & 63, rng, cfg);
    }
    for (int b = 0; b < 2; b++) {
      if (dbwe >> b & 1) {
        Bits w(DB_ROW_W);
        w.copy_from(0, wd, b * DB_ROW_W, DB_ROW_W);
        db[b]->write((t.o_db_waddr >> (6 * b)) & 63, w);
      }
    }
  }
#endif

  // Victim buffer observation, from the observer bound into the victim buffer
  if (!g_vb_scope) {
    fail("the victim buffer observer is not bound into the design");
    return;
  }
  svSetScope(g_vb_scope);
  vb_valid_ = 0;
  for (int v = 0; v < VB_ENTRIES; v++) {
    svBit valid = 0;
    long long addr = 0;
    int presence = 0;
    ehn_tb_vb_entry(v, &valid, &addr, &presence);
    vb_valid_ |= (uint32_t)(valid & 1) << v;
    vb_addr_[v] = (uint64_t)addr;
    vb_presence_[v] = (uint32_t)presence;
  }
  uint64_t live = __builtin_popcount(vb_valid_);
  if (live > counters["vb_peak"]) counters["vb_peak"] = live;
  if (live == VB_ENTRIES) counters["vb_full_cycles"]++;
}

std::vector<uint64_t> Env::perf_counts() {
  std::vector<uint64_t> counts(PERF_COUNTS, 0);
  if (!g_perf_scope) {
    fail("the stall counters are not bound into the design");
    return counts;
  }
  svSetScope(g_perf_scope);
  for (int i = 0; i < PERF_COUNTS; i++) counts[i] = (uint64_t)ehn_tb_perf_count(i);
  return counts;
}

void Env::link_cycle() {
  Vehn_top& t = *dut_->top;
  bool in_reset = reset_left_ > 0;

  // Outbound flits from the slice, delivered in the order RSP, DAT, SNP, REQ
  struct Out {
    int ch;
    bool valid;
  } outs[] = {{CH_RSP, (bool)t.o_txrsp_flitv},
              {CH_DAT, (bool)t.o_txdat_flitv},
              {CH_SNP, (bool)t.o_txsnp_flitv},
              {CH_REQ, (bool)t.o_txreq_flitv}};
  for (auto& o : outs) {
    if (!o.valid) continue;
    if (in_reset) {
      if (reset_seen_ > 1) fail("slice sent a %s flit during reset", chan_name(o.ch));
      continue;
    }
    OutLink& ol = out_[o.ch];
    if (ol.held_by_slice <= 0) {
      fail("slice sent a %s flit without a credit", chan_name(o.ch));
      continue;
    }
    ol.held_by_slice--;
    ol.received++;
    ol.return_at.push_back(now + rng.below(cfg.credit_delay_max + 1));
    int w = o.ch == CH_REQ ? REQ_FLIT_W : o.ch == CH_RSP ? RSP_FLIT_W : o.ch == CH_SNP ? SNP_FLIT_W : DAT_FLIT_W;
    Bits wire(w + par_width(w));
    if (o.ch == CH_REQ) port_to_bits(t.o_txreq_flit, wire);
    if (o.ch == CH_RSP) port_to_bits(t.o_txrsp_flit, wire);
    if (o.ch == CH_SNP) port_to_bits(t.o_txsnp_flit, wire);
    if (o.ch == CH_DAT) port_to_bits(t.o_txdat_flit, wire);
    Bits payload(w);
    payload.copy_from(0, wire, 0, w);
    uint32_t par = (uint32_t)wire.get(w, par_width(w));
    if (par != chunk_parity(payload, w)) fail("%s flit with bad parity %x (expected %x)", chan_name(o.ch), par, chunk_parity(payload, w));

    if (o.ch == CH_REQ) {
      mem->on_req(ReqFlit::unpack(payload));
    } else if (o.ch == CH_SNP) {
      SnpFlit f = SnpFlit::unpack(payload);
      Requester* r = requester_by_node(f.tgt_id);

      // DVM operations go to RN-D I/O requesters too
      if (f.opcode == SNP_DVM_OP) {
        counters["dvm_snoop_flits"]++;
        dvm->snoop(f);
        if (!r) {
          fail("SnpDVMOp txn %02x to node %u, which is not a requester", f.txn_id, f.tgt_id);
          continue;
        }
        r->on_snp(f);
        continue;
      }
      if (!r || !r->caching) {
        fail("%s txn %02x to node %u, which is not an RN-F", snp_op_name(f.opcode), f.txn_id, f.tgt_id);
        continue;
      }
      counters["snoops"]++;
      if (is_fwd_snoop(f.opcode)) counters["fwd_snoops"]++;
      r->on_snp(f);
    } else if (o.ch == CH_RSP) {
      RspFlit f = RspFlit::unpack(payload);
      if (f.tgt_id == cfg.mem_nid) {
        fail("RSP %s sent to the memory node", rsp_op_name(f.opcode));
        continue;
      }
      Requester* r = requester_by_node(f.tgt_id);
      if (!r) {
        fail("RSP %s txn %02x to unknown node %u", rsp_op_name(f.opcode), f.txn_id, f.tgt_id);
        continue;
      }
      r->on_rsp(f);
    } else {
      DatFlit f = DatFlit::unpack(payload);
      if (f.tgt_id == cfg.mem_nid) {
        counters["dat_to_mem"]++;
        mem->on_dat(f);
        continue;
      }
      Requester* r = requester_by_node(f.tgt_id);
      if (!r) {
        fail("DAT %s txn %02x to unknown node %u", dat_op_name(f.opcode), f.txn_id, f.tgt_id);
        continue;
      }
      r->on_dat(f);
    }
  }

  // Credits from the slice on its inbound channels
  uint8_t lcrdv[CH_COUNT] = {t.o_rxreq_lcrdv, t.o_rxrsp_lcrdv, 0, t.o_rxdat_lcrdv};
  for (int ch : {CH_REQ, CH_RSP, CH_DAT}) {
    InLink& il = in_[ch];
    if (lcrdv[ch]) {
      if (in_reset) {
        if (reset_seen_ > 1) fail("slice returned a %s credit during reset", chan_name(ch));
      } else {
        il.credits++;
        if (!first_credit_[ch]) first_credit_[ch] = now;
        if (ch == CH_REQ && !req_credit_seen_) {
          req_credit_seen_ = true;
          first_req_credit_ = now;
        }
        if (il.credits + (il.valid_next ? 1 : 0) > LINK_CREDITS) fail("slice granted more than %d %s credits", LINK_CREDITS, chan_name(ch));
      }
    }
    il.valid_next = false;
    if (in_reset) continue;
    if (il.credits > 0 && !il.queue.empty() && (rng.chance(cfg.in_flit_prob) || (ch == CH_REQ && il.sent == 0))) {
      il.flit_next = il.queue.front();
      il.queue.pop_front();
      il.par_xor_next = il.par_xor.front();
      il.par_xor.pop_front();
      if (corrupt_in) il.par_xor_next ^= corrupt_in((Chan)ch, il.flit_next);
      il.credits--;
      il.valid_next = true;
      il.sent++;
      if (ch == CH_REQ) {
        req_sent_cycles_.push_back(now + 1);
        ReqFlit rf = ReqFlit::unpack(il.flit_next);
        req_sampled_[rf.src_id << 8 | rf.txn_id] = now + 1;
        if (rf.opcode == REQ_DVM_OP) dvm->req_sampled(rf, now + 1, il.par_xor_next);
      }

      // Answers and beats in the DVM ID range go to the DVM slots
      if (ch == CH_RSP && is_dvm_id((uint32_t)il.flit_next.get(RSP_FLIT_W - 26, 8)))
        dvm->rsp_sampled(RspFlit::unpack(il.flit_next), now + 1, il.par_xor_next);
      if (ch == CH_DAT && is_dvm_id((uint32_t)il.flit_next.get(DAT_FLIT_W - 26, 8)))
        dvm->dat_sampled(DatFlit::unpack(il.flit_next), now + 1, il.par_xor_next);
    }
  }

  // Credits to the slice on its outbound channels
  for (int ch = 0; ch < CH_COUNT; ch++) {
    OutLink& ol = out_[ch];
    ol.lcrdv_next = false;
    if (in_reset) continue;
    while (!ol.return_at.empty() && ol.return_at.front() <= now) {
      ol.return_at.pop_front();
      ol.to_return++;
    }
    if (credit_hold >> ch & 1) continue;
    if (ol.to_return > 0 && rng.chance(cfg.credit_return_prob)) {
      ol.to_return--;
      ol.held_by_slice++;
      ol.lcrdv_next = true;
    }
  }
}

void Env::apb_cycle() {
  Vehn_top& t = *dut_->top;
  if (reset_left_ > 0) {
    apb.phase = 0;
    return;
  }
  if (apb.phase == 1) {
    apb.phase = 2;
    return;
  }
  if (apb.phase == 2) {
    if (!t.o_pready) return;
    Apb::Access a = apb.queue.front();
    if (a.write && a.err_dest) {
      *a.err_dest = t.o_pslverr ? 1 : 0;
      apb.queue.pop_front();
    } else if (a.write) {
      if ((bool)t.o_pslverr != a.expect_err)
        fail("APB write of %08x to %03x: PSLVERR %d, expected %d", a.data, a.addr, t.o_pslverr, a.expect_err);
      apb.queue.pop_front();
    } else if (a.poll_mask == 0) {
      if (a.dest) *a.dest = t.o_prdata;
      apb.queue.pop_front();
    } else if (a.once) {
      if (t.o_pslverr) fail("APB read of %03x: PSLVERR", a.addr);
      if ((t.o_prdata & a.poll_mask) != a.data)
        fail("APB read of %03x: %08x under mask %08x, expected %08x", a.addr, t.o_prdata & a.poll_mask, a.poll_mask,
             a.data);
      apb.queue.pop_front();
    } else {
      if (t.o_pslverr) fail("APB read of %03x: PSLVERR", a.addr);
      if ((t.o_prdata & a.poll_mask) == a.data) {
        apb.queue.pop_front();
      } else if (++apb.polls > 200000) {
        fail("APB poll of %03x never saw %08x under mask %08x (last %08x)", a.addr, a.data, a.poll_mask, t.o_prdata);
        apb.queue.pop_front();
      }
    }
    apb.phase = apb.queue.empty() ? 0 : 1;
    if (apb.queue.empty() && cfg_started_) {
      cfg_done_ = true;
      cfg_started_ = false;
    }
    return;
  }
  if (!apb.queue.empty()) apb.phase = 1;
}

void Env::progress_line() {
  uint64_t done = 0, out = 0, retried = 0;
  for (auto& r : rnf) {
    done += r->completed;
    out += r->outstanding();
    retried += r->retried;
  }
  for (auto& r : rni) {
    done += r->completed;
    out += r->outstanding();
    retried += r->retried;
  }
  note("%llu completed, %llu outstanding, %llu retried, %llu grants, %llu snoops, memory %llu reads %llu writes, "
       "%llu SF checks",
       (unsigned long long)done, (unsigned long long)out, (unsigned long long)retried,
       (unsigned long long)grants_total, (unsigned long long)counters["snoops"], (unsigned long long)mem->reads,
       (unsigned long long)mem->writes, (unsigned long long)refm->sf_checks);
  if (mem->dmt_reads || mem->dwt_writes || counters["fwd_snoops"] || counters["excl_pass"] ||
      counters["excl_fail"] || refm->atomics)
    note("direct: %llu DMT reads, %llu DWT writes, %llu forwarding snoops (%llu forwarded); %llu monitor "
         "operations, %llu atomics checked",
         (unsigned long long)mem->dmt_reads, (unsigned long long)mem->dwt_writes,
         (unsigned long long)counters["fwd_snoops"], (unsigned long long)counters["fwd_data"],
         (unsigned long long)refm->monitor_ops, (unsigned long long)refm->atomics);
  if (dvm->sampled) dvm->report();
  if (refm->stash_requests)
    note("stash: %llu requests, %llu with a valid target, %llu stash snoops, %llu pulls, %llu refusals, %llu "
         "pulled lines checked",
         (unsigned long long)refm->stash_requests, (unsigned long long)refm->stash_valid_requests,
         (unsigned long long)refm->stash_snoops, (unsigned long long)counters["stash_pulls"],
         (unsigned long long)counters["stash_refusals"], (unsigned long long)refm->stash_fills);
}

int Env::run(Test& test) {
  Vehn_top& t = *dut_->top;
  g_log.test = test.name;
  test_ = &test;
  note("seed %llu, %d RN-F, %d RN-I, %zu footprint lines, SF sets %d", (unsigned long long)cfg.seed, cfg.num_rnf,
       cfg.num_rni, cfg.footprint.size(), cfg.sf_sets);
  for (uint64_t l : cfg.footprint) refm->ref(l);

  // Start in reset
  reset_left_ = 8;
  t.i_clk = 0;
  drive_inputs();
  t.eval();
  test.start(*this);

  // Stop a run that outlasts the cycle limit, as a failure
  const char* limit_text = getenv("EHN_TB_CYCLE_LIMIT");
  uint64_t cycle_limit = limit_text ? strtoull(limit_text, nullptr, 0) : 0;

  bool done = false;
  while (!done && !g_log.failed) {
    g_log.cycle = now;
    if (cycle_limit && now >= cycle_limit) {
      fail("cycle limit of %llu reached", (unsigned long long)cycle_limit);
      break;
    }
    drive_inputs();
    t.i_clk = 0;
    t.eval();

    if (reset_left_ > 0) {
      if (reset_seen_ == 0) reset_models();
      reset_seen_++;
    }
    sram_cycle();
    link_cycle();
    apb_cycle();
    if (reset_left_ == 0 && t.o_err_irq && !cfg.allow_irq && !g_log.failed) fail("error interrupt raised");
    if (reset_left_ == 0) {
      for (auto& r : rnf) r->cycle();
      for (auto& r : rni) r->cycle();
      for (auto& r : foreign) r->cycle();
      mem->cycle();
      mesh_cycle();
      refm->check_invariants();
    }
    done = test.step(*this);

    // Watchdog
    bool busy = false;
    for (auto& r : rnf) busy |= r->outstanding() > 0 || r->stash_busy();
    for (auto& r : rni) busy |= r->outstanding() > 0;
    if (!busy || reset_left_ > 0) last_progress_ = now;
    if (now - last_progress_ > cfg.watchdog_cycles) {
      std::string s;
      for (auto& r : rnf) {
        if (r->outstanding()) s += " RN-F" + std::to_string(r->index) + ":" + std::to_string(r->outstanding());
        if (r->stash_busy()) s += " RN-F" + std::to_string(r->index) + ":pull";
      }
      for (auto& r : rni)
        if (r->outstanding()) s += " RN-I" + std::to_string(r->index) + ":" + std::to_string(r->outstanding());
      fail("no progress for %llu cycles; outstanding:%s", (unsigned long long)cfg.watchdog_cycles, s.c_str());
    }
    if (cfg.progress_every && now % cfg.progress_every == 0 && now) progress_line();

    t.i_clk = 1;
    t.eval();
    if (reset_left_ > 0 && --reset_left_ == 0) reset_seen_ = 0;
    now++;
    if (dut_->ctx.gotFinish()) fail("the design called $finish");
  }

  g_log.cycle = now;
  if (!g_log.failed) {
    test.report(*this);
  }
  progress_line();
  for (auto& r : rnf) {
    std::string ops;
    for (auto& kv : r->op_count) ops += std::string(" ") + req_op_name(kv.first) + "=" + std::to_string(kv.second);
    if (g_log.verbose) note("RN-F %d:%s", r->index, ops.c_str());
  }
  if (g_log.failed) {
    printf("[%s] FAIL: %s\n", test.name.c_str(), g_log.reason.c_str());
    return 1;
  }
  printf("[%s] PASS after %llu cycles\n", test.name.c_str(), (unsigned long long)now);
  return 0;
}

}  // namespace ehn
