// Memory node model

#include "ehn_tb_env.h"

namespace ehn {

LineData initial_line(uint64_t seed, uint64_t line) {
  LineData d;
  uint64_t x = seed * 0x9e3779b97f4a7c15ull ^ line * 0xbf58476d1ce4e5b9ull;
  for (int i = 0; i < LINE_BYTES; i += 8) {
    x ^= x >> 31;
    x *= 0x94d049bb133111ebull;
    x ^= x >> 29;
    x += 0x2545f4914f6cdd1dull;
    std::memcpy(d.b + i, &x, 8);
  }
  return d;
}

Memory::Memory(Env& env, uint64_t seed) : env_(env), rng_(seed) {}

LineData& Memory::line(uint64_t l) {
  auto it = store_.find(l);
  if (it == store_.end()) it = store_.emplace(l, initial_line(env_.cfg.seed, l)).first;
  return it->second;
}

void Memory::reset() {
  ops_.clear();
  dbids_.clear();
}

void Memory::on_req(const ReqFlit& f) {
  const Config& cfg = env_.cfg;
  uint64_t l = f.addr >> 6;
  bool write = f.opcode == REQ_WRITE_NO_SNP_FULL || f.opcode == REQ_WRITE_NO_SNP_PTL;

  if (f.tgt_id != cfg.mem_nid) fail("memory: REQ %s for node %u, the map gives %u", req_op_name(f.opcode), f.tgt_id, cfg.mem_nid);
  if (f.src_id != cfg.slice_nid) fail("memory: REQ from node %u", f.src_id);
  if (f.opcode != REQ_READ_NO_SNP && !write) {
    fail("memory: REQ opcode %s is not a memory request", req_op_name(f.opcode));
    return;
  }
  if (f.size != 6) fail("memory: %s size %u", req_op_name(f.opcode), f.size);
  if (f.addr & 63) fail("memory: %s address %llx is not line aligned", req_op_name(f.opcode), (unsigned long long)f.addr);
  if (!write && (f.txn_id >= 0x40 || !f.allow_retry || f.exp_comp_ack))
    fail("memory: read txn %02x allow_retry %u exp_comp_ack %u", f.txn_id, f.allow_retry, f.exp_comp_ack);

  // A request whose return_nid is not the slice is a direct transfer for that requester
  bool direct = f.return_nid != cfg.slice_nid;
  if (direct) {
    Requester* r = env_.requester_by_node(f.return_nid);
    if (!r) fail("memory: %s txn %02x with return_nid %u, which is neither the slice nor a requester",
                 req_op_name(f.opcode), f.txn_id, f.return_nid);
    if (f.txn_id >= 0x40) fail("memory: direct %s txn %02x is not a tracker entry", req_op_name(f.opcode), f.txn_id);
  } else if (write && (f.txn_id < 0x80 || f.txn_id > 0x8f)) {
    fail("memory: write txn %02x outside the write slots", f.txn_id);
  }
  if (!env_.mapped(f.addr)) fail("memory: request to unmapped address %llx", (unsigned long long)f.addr);

  for (auto& o : ops_) {
    if (o.txn_id == f.txn_id && o.write == write && (!o.write || o.state < 2))
      fail("memory: txn %02x reused while still in flight", f.txn_id);
    if (o.line == l && !o.done_for_order)
      fail("memory: %s to line %llx while an older %s to it has not completed", req_op_name(f.opcode),
           (unsigned long long)l, o.write ? "write" : "read");
  }

  Op o{};
  o.write = write;
  o.line = l;
  o.txn_id = f.txn_id;
  o.src = f.src_id;
  o.full = f.opcode == REQ_WRITE_NO_SNP_FULL;
  o.state = 0;
  o.dbid = -1;
  o.direct = direct;
  o.return_nid = f.return_nid;
  o.return_txn_id = f.return_txn_id;
  if (direct) (write ? dwt_writes : dmt_reads)++;
  if (write) {
    int id = 0;
    while (dbids_.count(id)) id++;
    dbids_.insert(id);
    o.dbid = id;
    o.ready = env_.now + rng_.range(4, 40);
    writes++;
    if (on_write) on_write(l, o.full);
  } else {
    o.ready = env_.now + rng_.range(cfg.mem_lat_min, cfg.mem_lat_max);
    reads++;
  }
  ops_.push_back(o);
  debug("MEM %s txn %02x line %llx from %u return_nid %u return_txn %02x", req_op_name(f.opcode), f.txn_id,
        (unsigned long long)l, f.src_id, f.return_nid, f.return_txn_id);
  env_.note_progress();
}

void Memory::on_dat(const DatFlit& f) {
  if (f.opcode != DAT_NON_COPY_BACK_WR_DATA) {
    fail("memory: DAT %s", dat_op_name(f.opcode));
    return;
  }
  for (size_t i = 0; i < ops_.size(); i++) {
    Op& o = ops_[i];
    if (!o.write || o.dbid != (int)f.txn_id || o.state < 1 || o.state >= 2) continue;
    if (o.got[f.data_id]) fail("memory: write data beat %u twice for DBID %02x", f.data_id, f.txn_id);
    if (o.full && f.be != 0xffffffffu) fail("memory: WriteNoSnpFull beat %u with byte enables %08x", f.data_id, f.be);
    if (f.poison && !env_.cfg.mem_accept_poison) fail("memory: write data with poison %x", f.poison);
    uint32_t from = o.direct ? o.return_nid : env_.cfg.slice_nid;
    if (f.src_id != from)
      fail("memory: write data for DBID %02x from node %u, expected %u", f.txn_id, f.src_id, from);
    for (size_t j = 0; j < i; j++)
      if (ops_[j].write && ops_[j].line == o.line && ops_[j].state < 2)
        fail("memory: write data for line %llx arrived before the data of an older write to it",
             (unsigned long long)o.line);
    LineData& m = line(o.line);
    for (int b = 0; b < BEAT_BYTES; b++)
      if (f.be >> b & 1) m.b[32 * f.data_id + b] = f.data[b];

    // A granule written whole without poison is clean again, a poisoned one stays poisoned
    uint8_t& p = poison(o.line);
    for (int g = 0; g < 4; g++) {
      int bit = 4 * f.data_id + g;
      if (f.poison >> g & 1) {
        p |= 1 << bit;
      } else if ((f.be >> (8 * g) & 0xff) == 0xff) {
        p &= ~(1 << bit);
      }
    }
    if (f.poison) poisoned_writes++;
    o.got[f.data_id] = true;
    if (o.got[0] && o.got[1]) {
      o.state = 2;
      o.ready = env_.now + rng_.range(1, 10);
      dbids_.erase(o.dbid);
    }
    env_.note_progress();
    return;
  }
  fail("memory: write data with TxnID %02x matches no write waiting for data", f.txn_id);
}

void Memory::cycle() {
  for (size_t i = 0; i < ops_.size();) {
    Op& o = ops_[i];
    bool remove = false;
    if (o.ready <= env_.now) {
      if (!o.write) {
        // Reads wait for the data of older writes to the line
        bool blocked = false;
        for (size_t j = 0; j < i; j++)
          if (ops_[j].write && ops_[j].line == o.line && ops_[j].state < 2) blocked = true;
        if (!blocked && read_gate && !read_gate(o.line, o.txn_id)) blocked = true;
        if (!blocked) {
          LineData& m = line(o.line);
          uint8_t p = poison(o.line);
          DatFlit d[2];
          for (int beat = 0; beat < 2; beat++) {
            d[beat].tgt_id = o.src;
            d[beat].src_id = env_.cfg.mem_nid;
            d[beat].txn_id = o.txn_id;
            d[beat].opcode = DAT_COMP_DATA;
            d[beat].resp = RESP_UC;
            d[beat].resp_err = p ? ERR_DERR : ERR_OK;
            d[beat].data_id = beat;
            d[beat].poison = p >> (4 * beat) & 0xf;
            d[beat].be = 0xffffffffu;
            std::memcpy(d[beat].data, m.b + 32 * beat, BEAT_BYTES);
          }
          if (on_read) on_read(o.line, o.txn_id, d);
          int first = (int)rng_.below(2);
          debug("MEM CompData txn %02x line %llx to %u%s", o.direct ? o.return_txn_id : o.txn_id,
                (unsigned long long)o.line, o.direct ? o.return_nid : o.src, o.direct ? " (DMT)" : "");
          if (!o.direct) {
            for (int k = 0; k < 2; k++) env_.send(CH_DAT, d[k ^ first].pack());
          } else {
            // DMT: the data goes to the requester, the receipt to the slice
            for (int k = 0; k < 2; k++) {
              DatFlit b = d[k ^ first];
              b.tgt_id = o.return_nid;
              b.txn_id = o.return_txn_id;
              b.dbid = o.txn_id;
              b.home_nid = env_.cfg.slice_nid;
              env_.mesh_send(CH_DAT, b.pack());
            }
            if (drop_receipt && drop_receipt(o.line, o.txn_id)) {
              receipts_dropped++;
              debug("MEM ReadReceipt txn %02x line %llx dropped", o.txn_id, (unsigned long long)o.line);
            } else {
              debug("MEM ReadReceipt txn %02x line %llx", o.txn_id, (unsigned long long)o.line);
              RspFlit r;
              r.tgt_id = o.src;
              r.src_id = env_.cfg.mem_nid;
              r.txn_id = o.txn_id;
              r.opcode = RSP_READ_RECEIPT;
              env_.send(CH_RSP, r.pack());
            }
          }
          remove = true;
        }
      } else if (o.state == 0 && o.direct) {
        // DWT: DBIDResp to the requester, which sends its data here
        RspFlit r;
        r.tgt_id = o.return_nid;
        r.src_id = env_.cfg.mem_nid;
        r.txn_id = o.return_txn_id;
        r.dbid = o.dbid;
        r.opcode = RSP_DBID_RESP;
        debug("MEM DBIDResp txn %02x dbid %02x line %llx to %u (DWT)", r.txn_id, r.dbid, (unsigned long long)o.line,
              r.tgt_id);
        env_.mesh_send(CH_RSP, r.pack());
        o.state = 1;
        o.comp_sent = false;
      } else if (o.state == 0) {
        bool split = rng_.chance(env_.cfg.mem_split_comp_prob);
        RspFlit r;
        r.tgt_id = o.src;
        r.src_id = env_.cfg.mem_nid;
        r.txn_id = o.txn_id;
        r.dbid = o.dbid;
        r.opcode = split ? RSP_DBID_RESP : RSP_COMP_DBID_RESP;
        if (!split && write_resp_err) r.resp_err = (uint32_t)write_resp_err(o.line);
        debug("MEM %s txn %02x dbid %02x line %llx", rsp_op_name(r.opcode), r.txn_id, r.dbid, (unsigned long long)o.line);
        env_.send(CH_RSP, r.pack());
        o.state = 1;
        o.comp_sent = !split;
        o.done_for_order = !split;
      } else if (o.state == 2) {
        if (!o.comp_sent) {
          RspFlit r;
          r.tgt_id = o.src;
          r.src_id = env_.cfg.mem_nid;
          r.txn_id = o.txn_id;
          r.opcode = RSP_COMP;
          if (write_resp_err) r.resp_err = (uint32_t)write_resp_err(o.line);
          debug("MEM Comp txn %02x line %llx", r.txn_id, (unsigned long long)o.line);
          env_.send(CH_RSP, r.pack());
        }
        remove = true;
      }
    }
    if (remove) {
      ops_.erase(ops_.begin() + i);
    } else {
      i++;
    }
  }
}

}  // namespace ehn
