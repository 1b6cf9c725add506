// Request decode and checks

module ehn_ingress_decode
  import ehn_pkg::*;
(
    // Only the requester bases, the address map, the hash check and the DVM
    // enable and RN-D mask are read
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [3:0] i_slice_idx,
    // Requests are routed by the slice hash, so the target ID is not checked
    // verilator lint_off UNUSEDSIGNAL
    input req_flit_t i_req,
    // verilator lint_on UNUSEDSIGNAL
    output trk_alloc_t o_alloc,
    output logic o_allow_retry,
    output pcrd_type_t o_pcrd_type,
    output logic o_rn_known,
    output logic o_dvm
);

  localparam int RNI_IDX_W = $clog2(NUM_RNI);

  logic [NODE_ID_W-1:0] rnf_offset;
  logic [NODE_ID_W-1:0] rni_offset;
  logic src_rnf;
  logic src_rni;
  logic op_known;
  logic op_io_ok;
  logic excl_ok;
  logic ack_must;
  logic ack_never;
  logic illegal;
  logic mapped;
  logic is_dvm;
  logic dvm_src_ok;
  logic dvm_legal;

  // The memory node of the region is looked up again by the memory interface
  // verilator lint_off UNUSEDSIGNAL
  node_id_t map_nid;
  // verilator lint_on UNUSEDSIGNAL
  logic misrouted;

  // Decode the source ID
  assign rnf_offset = i_req.src_id - i_cfg.rnf_base;
  assign rni_offset = i_req.src_id - i_cfg.rni_base;
  assign src_rnf = rnf_offset < NODE_ID_W'(NUM_RNF);
  assign src_rni = rni_offset < NODE_ID_W'(NUM_RNI);

  // Check opcode legality
  assign op_known = i_req.opcode inside {[REQ_READ_NO_SNP : REQ_ATOMIC_COMPARE]};
  assign op_io_ok = i_req.opcode inside {REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL,
                                         REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_FULL,
                                         REQ_WRITE_NO_SNP_PTL, REQ_CLEAN_SHARED,
                                         REQ_CLEAN_INVALID, REQ_MAKE_INVALID,
                                         REQ_WRITE_UNIQUE_PTL_STASH, REQ_WRITE_UNIQUE_FULL_STASH,
                                         REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED,
                                         REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP,
                                         REQ_ATOMIC_COMPARE};
  assign excl_ok = src_rnf && (i_req.opcode inside {REQ_READ_CLEAN, REQ_READ_SHARED,
                                                    REQ_READ_NOT_SHARED_DIRTY, REQ_READ_NO_SNP,
                                                    REQ_CLEAN_UNIQUE, REQ_WRITE_NO_SNP_FULL,
                                                    REQ_WRITE_NO_SNP_PTL});
  assign ack_must = i_req.opcode inside {REQ_READ_CLEAN, REQ_READ_SHARED,
                                         REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE,
                                         REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
  assign ack_never = i_req.opcode inside {REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL,
                                          REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL, REQ_EVICT,
                                          REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID,
                                          REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED};

  assign illegal = !op_known || !(src_rnf || src_rni) || (!src_rnf && !op_io_ok) ||
      (ack_must && !i_req.exp_comp_ack) || (ack_never && i_req.exp_comp_ack) ||
      (i_req.excl && !excl_ok);

  // Check a DVMOp. Its address carries payload, so the map and the hash are not
  // checked, and its other fields are ignored.
  assign is_dvm = (i_req.opcode == REQ_DVM_OP);
  assign dvm_src_ok = src_rnf || (src_rni && i_cfg.dvm_rnd_mask[rni_offset[RNI_IDX_W-1:0]]);
  assign dvm_legal = is_dvm && i_cfg.dvm_en && dvm_src_ok && !i_req.exp_comp_ack;

  // Check the address map and the slice hash
  always_comb begin
    mapped = map_hit(i_cfg, i_req.addr, map_nid);
  end

  assign misrouted = i_cfg.hash_check_en && (slice_hash(i_req.addr) != i_slice_idx);

  // Build the decoded request
  always_comb begin
    o_alloc = '0;
    o_alloc.opcode = i_req.opcode;
    o_alloc.addr = i_req.addr;
    o_alloc.src_id = i_req.src_id;
    o_alloc.txn_id = i_req.txn_id;
    o_alloc.is_rnf = src_rnf;
    if (src_rnf) begin
      o_alloc.rn = RN_IDX_W'(rnf_offset);
    end else begin
      o_alloc.rn = RN_IDX_W'(NUM_RNF) + RN_IDX_W'(rni_offset);
    end
    o_alloc.qos_class = i_req.qos[QOS_W-1-:2];
    o_alloc.qos = i_req.qos;
    o_alloc.size = i_req.size;
    o_alloc.exp_comp_ack = i_req.exp_comp_ack;
    o_alloc.excl = i_req.excl;
    o_alloc.lpid = i_req.lpid;
    o_alloc.atomic_op = i_req.atomic_op;
    o_alloc.return_nid = i_req.return_nid;
    o_alloc.return_txn_id = i_req.return_txn_id;
    o_alloc.stash_nid = i_req.stash_nid;
    o_alloc.stash_nid_valid = i_req.stash_nid_valid;
    o_alloc.with_credit = 1'b0;
    if (is_dvm) begin
      o_alloc.err = dvm_legal ? REQ_ERR_NONE : REQ_ERR_ILLEGAL;
    end else if (illegal) begin
      o_alloc.err = REQ_ERR_ILLEGAL;
    end else if (!mapped) begin
      o_alloc.err = REQ_ERR_UNMAPPED;
    end else if (misrouted) begin
      o_alloc.err = REQ_ERR_MISROUTE;
    end else begin
      o_alloc.err = REQ_ERR_NONE;
    end
    o_allow_retry = i_req.allow_retry;
    o_pcrd_type = i_req.pcrd_type;
    o_rn_known = src_rnf || src_rni;
    o_dvm = dvm_legal;
  end

  // Assertions

`ifndef SYNTHESIS
  // An empty link FIFO may show X on the request
  always_comb begin
    if (!$isunknown({i_req, i_cfg})) begin
      assert final (!o_rn_known || 32'(o_alloc.rn) < NUM_RN)
      else $error("requester index past the last requester");
      assert final (o_alloc.is_rnf == (32'(o_alloc.rn) < NUM_RNF) || !o_rn_known)
      else $error("requester index on the wrong side of the RN-F range");
      assert final (o_alloc.err != REQ_ERR_NONE || o_dvm ||
                    (o_rn_known && op_known && mapped && !misrouted))
      else $error("request without an error from an unknown source or to an unmapped address");
      assert final (!o_dvm || (o_rn_known && i_cfg.dvm_en && o_alloc.err == REQ_ERR_NONE))
      else $error("DVMOp taken as legal from an unknown source or while DVM is off");
      assert final (o_alloc.err != REQ_ERR_NONE || !o_alloc.excl || o_alloc.is_rnf)
      else $error("exclusive request from an I/O requester taken without an error");
      assert final (o_alloc.err != REQ_ERR_NONE || !ack_must || o_alloc.exp_comp_ack)
      else $error("request that needs CompAck taken without ExpCompAck");
    end
  end
`endif

endmodule
