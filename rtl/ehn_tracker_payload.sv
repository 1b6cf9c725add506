// Tracker entry payload

module ehn_tracker_payload
  import ehn_pkg::*;
#(
    parameter int ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request and outcome payloads
    input logic i_alloc,
    input trk_alloc_t i_alloc_req,
    input logic i_effective,
    input logic i_out_en,
    input pass_out_t i_out,
    input logic i_snp_en,
    input snp_result_t i_snp_res,
    input logic i_wdata_en,
    input wdata_result_t i_wdata_res,
    input logic i_mon_en,
    input logic i_mon_exok,
    input logic i_alu_en,
    input logic i_alu_derr,
    input logic i_alu_malformed,
    input logic i_set_next,
    input trk_id_t i_next_id,
    input logic i_new,
    input vb_id_t i_vb_hit_idx,

    // Line frees
    input logic i_err_flow,
    input logic i_send_load,
    input logic i_line_drop,

    // Flow state carried by the pass
    input pass_kind_e i_kind,
    input logic i_ev_snp,
    input logic i_ev_wdata,
    input logic [3:0] i_lacked,
    input logic i_mon_done,
    input logic i_alu_done,

    // Stored fields
    output req_op_e o_opcode,
    output addr_t o_addr,
    output node_id_t o_src_id,
    output txn_id_t o_txn_id,
    output qos_class_t o_class,
    output logic [QOS_W-1:0] o_qos,
    output logic o_exp_ack,
    output node_id_t o_stash_nid,
    output logic o_has_line,
    output logic o_has_operand,
    output logic o_sf_lock,
    output logic o_slc_lock,
    output db_line_t o_line,
    output db_line_t o_operand,
    output trk_id_t o_next,
    output vb_id_t o_vb_idx,
    output way_t o_sf_way,
    output way_t o_slc_way,
    output pass_req_t o_pass
);

  localparam trk_id_t SELF = trk_id_t'(ID);

  // Request payload, written at allocation and not reset
  req_op_e opcode_r;
  addr_t addr_r;
  node_id_t src_id_r;
  txn_id_t txn_id_r;
  rn_idx_t rn_r;
  logic is_rnf_r;
  qos_class_t class_r;
  logic [QOS_W-1:0] qos_r;
  logic exp_ack_r;
  logic excl_r;
  logic lpid_r;
  logic [2:0] size_r;
  atomic_op_e atomic_op_r;
  node_id_t stash_nid_r;
  logic stash_valid_r;
  snp_result_t snp_res_r;
  wdata_result_t wdata_res_r;
  flow_ctx_t ctx_r;
  db_line_t line_r;
  db_line_t operand_r;
  logic exok_r;
  logic alu_derr_r;
  logic alu_malformed_r;
  vb_id_t vb_idx_r;
  trk_id_t next_r;
  way_t sf_way_r;
  way_t slc_way_r;
  logic has_line_r;
  logic has_operand_r;
  logic sf_lock_r;
  logic slc_lock_r;

  // Store the request
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      opcode_r <= i_alloc_req.opcode;
      addr_r <= i_alloc_req.addr;
      src_id_r <= i_alloc_req.src_id;
      txn_id_r <= i_alloc_req.txn_id;
      rn_r <= i_alloc_req.rn;
      is_rnf_r <= i_alloc_req.is_rnf;
      class_r <= i_alloc_req.qos_class;
      qos_r <= i_alloc_req.qos;
      exp_ack_r <= i_alloc_req.exp_comp_ack;
      excl_r <= i_alloc_req.excl;
      lpid_r <= i_alloc_req.lpid[0];
      size_r <= i_alloc_req.size;
      atomic_op_r <= i_alloc_req.atomic_op;
      stash_nid_r <= i_alloc_req.stash_nid;
      stash_valid_r <= i_alloc_req.stash_nid_valid;
    end
  end

  // Store outcome and event payloads
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      ctx_r <= '0;
    end else if (i_effective) begin
      ctx_r <= i_out.ctx;
    end
    if (i_effective && i_out.has_line) begin
      line_r <= i_out.line;
    end
    if (i_effective && i_out.has_operand) begin
      operand_r <= i_out.operand_line;
    end
    if (i_mon_en) begin
      exok_r <= i_mon_exok;
    end
    if (i_alu_en) begin
      alu_derr_r <= i_alu_derr;
      alu_malformed_r <= i_alu_malformed;
    end
    if (i_effective && i_out.sf_lock) begin
      sf_way_r <= i_out.sf_way;
    end
    if (i_effective && i_out.slc_lock) begin
      slc_way_r <= i_out.slc_way;
    end
    if (i_snp_en) begin
      snp_res_r <= i_snp_res;
    end
    if (i_wdata_en) begin
      wdata_res_r <= i_wdata_res;
    end
    if (i_set_next) begin
      next_r <= i_next_id;
    end
    if (i_new) begin
      vb_idx_r <= i_vb_hit_idx;
    end else if (i_out_en && i_out.vb_wait) begin
      vb_idx_r <= i_out.vb_idx;
    end
  end

  // Hold the data-buffer line and the way locks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_line_r <= 1'b0;
      has_operand_r <= 1'b0;
      sf_lock_r <= 1'b0;
      slc_lock_r <= 1'b0;
    end else if (i_alloc) begin
      has_line_r <= 1'b0;
      has_operand_r <= 1'b0;
      sf_lock_r <= 1'b0;
      slc_lock_r <= 1'b0;
    end else begin
      if (i_effective && i_out.line_handed) begin
        has_line_r <= 1'b0;
      end else if (i_effective && i_out.has_line) begin
        has_line_r <= 1'b1;
      end else if (((i_send_load && !i_err_flow) || i_line_drop) && !has_operand_r) begin
        has_line_r <= 1'b0;
      end

      // Hold the atomic's operand line. A CompData from it or a drop frees it first.
      if (i_effective && i_out.has_operand) begin
        has_operand_r <= 1'b1;
      end else if ((i_send_load && !i_err_flow) || i_line_drop) begin
        has_operand_r <= 1'b0;
      end
      if (i_effective && i_out.sf_lock) begin
        sf_lock_r <= 1'b1;
      end
      if (i_effective && i_out.slc_lock) begin
        slc_lock_r <= 1'b1;
      end
    end
  end

  assign o_has_line = has_line_r;
  assign o_has_operand = has_operand_r;
  assign o_sf_lock = sf_lock_r;
  assign o_slc_lock = slc_lock_r;
  assign o_opcode = opcode_r;
  assign o_addr = addr_r;
  assign o_src_id = src_id_r;
  assign o_txn_id = txn_id_r;
  assign o_class = class_r;
  assign o_qos = qos_r;
  assign o_exp_ack = exp_ack_r;
  assign o_stash_nid = stash_nid_r;
  assign o_line = line_r;
  assign o_operand = operand_r;
  assign o_next = next_r;
  assign o_vb_idx = vb_idx_r;
  assign o_sf_way = sf_way_r;
  assign o_slc_way = slc_way_r;

  // Pass request
  always_comb begin
    o_pass = '0;
    o_pass.kind = i_kind;
    o_pass.trk = SELF;
    o_pass.opcode = opcode_r;
    o_pass.addr = line_of(addr_r);
    o_pass.rn = rn_r;
    o_pass.is_rnf = is_rnf_r;
    o_pass.qos_class = class_r;
    o_pass.exp_comp_ack = exp_ack_r;
    o_pass.ctx = ctx_r;
    o_pass.has_line = has_line_r;
    o_pass.line = line_r;
    o_pass.snp_valid = i_ev_snp;
    o_pass.snp = snp_res_r;
    o_pass.wdata_valid = i_ev_wdata;
    o_pass.wdata = wdata_res_r;
    o_pass.lacked = (i_kind == PASS_REPLAY) ? i_lacked : '0;
    o_pass.monitor_done = i_mon_done;
    o_pass.exok = exok_r;
    o_pass.alu_done = i_alu_done;
    o_pass.alu_derr = alu_derr_r;
    o_pass.alu_malformed = alu_malformed_r;
    o_pass.has_operand = has_operand_r;
    o_pass.operand_line = operand_r;
    o_pass.src_id = src_id_r;
    o_pass.txn_id = txn_id_r;
    o_pass.excl = excl_r;
    o_pass.lpid = lpid_r;
    o_pass.size = size_r;
    o_pass.offset = addr_r[LINE_OFF_W-1:0];
    o_pass.atomic_op = atomic_op_r;
    o_pass.stash_nid = stash_nid_r;
    o_pass.stash_nid_valid = stash_valid_r;
  end

  // Fields this module does not use
  logic unused_fields;
  assign unused_fields = ^{i_alloc_req, i_out};

endmodule
