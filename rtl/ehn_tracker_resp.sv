// Tracker entry responses

module ehn_tracker_resp
  import ehn_pkg::*;
  import ehn_tracker_pkg::*;
#(
    parameter int ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request and flow
    input logic i_alloc,
    input trk_alloc_t i_alloc_req,
    input node_id_t i_src_id,
    input txn_id_t i_txn_id,
    input node_id_t i_stash_nid,
    input logic i_exp_ack,
    input logic i_live,
    input logic [QOS_W-1:0] i_qos,
    input db_line_t i_line,
    input logic i_rdata_op,
    input logic i_wdata_op,
    input logic i_err_flow,
    input logic i_err_start,
    input logic i_effective,
    input pass_out_t i_out,
    input logic i_comp_now,
    input logic i_cdata_now,
    input logic i_absorb_cdata,
    input logic i_absorb_dbid,
    input logic i_absorb_comp,

    // CompAcks routed to the entry
    input logic i_ack_en,
    input node_id_t i_ack_src,

    // Sends
    input logic i_rsp_load,
    input logic i_rsp_done,
    input logic i_send_load,
    input logic i_send_done,

    // Status
    output logic o_dbid_pend,
    output logic o_dbid_done,
    output logic o_comp_pend,
    output logic o_cdata_pend,
    output logic o_cdata_busy,
    output logic o_rsp_busy,
    output logic o_owe,
    output logic o_ack_wait,
    output logic o_ack_stray,
    output logic o_rsp_want,
    output rsp_flit_t o_rsp,
    output logic o_send_want,
    output db_send_t o_send
);

  localparam trk_id_t SELF = trk_id_t'(ID);

  rsp_op_e dbid_op_r;
  resp_err_e dbid_err_r;
  resp_t resp_r;
  resp_err_e resp_err_r;
  logic dbid_pend_r;
  logic comp_pend_r;
  logic cdata_pend_r;
  logic cdata_busy_r;
  logic rsp_busy_r;
  logic comp_done_r;
  logic dbid_done_r;
  logic early_pend_r;
  logic early_given_r;
  resp_t early_resp_r;
  resp_err_e early_err_r;
  logic to_stash_r;
  logic ack_got_r;
  logic stash_ack_exp_r;
  logic stash_ack_got_r;
  logic ack_ok;
  logic stash_ack_ok;
  logic alloc_err;
  logic alloc_dvm;

  // An illegal DVMOp takes DBIDResp and Comp with NDERR as two responses, both
  // due from the allocation, so the Comp may leave before its one data beat
  assign alloc_err = (i_alloc_req.err != REQ_ERR_NONE);
  assign alloc_dvm = is_dvm_op(i_alloc_req.opcode);

  // Store the completion fields
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      resp_r <= RESP_I;
      resp_err_r <= RESP_ERR_NDERR;
      dbid_err_r <= alloc_dvm ? RESP_ERR_OK : RESP_ERR_NDERR;
      dbid_op_r <= (has_rdata(i_alloc_req.opcode) || alloc_dvm) ? RSP_DBID_RESP :
          RSP_COMP_DBID_RESP;
    end else if (i_err_start) begin
      resp_r <= RESP_I;
      resp_err_r <= RESP_ERR_NDERR;
      dbid_err_r <= RESP_ERR_NDERR;
      dbid_op_r <= i_rdata_op ? RSP_DBID_RESP : RSP_COMP_DBID_RESP;
    end else if (i_absorb_cdata || i_absorb_comp) begin
      resp_r <= RESP_I;
      resp_err_r <= RESP_ERR_NDERR;
    end else if (i_absorb_dbid) begin
      dbid_op_r  <= RSP_COMP_DBID_RESP;
      dbid_err_r <= RESP_ERR_NDERR;
    end else if (i_effective) begin
      resp_r <= i_out.resp;
      resp_err_r <= i_out.resp_err;
      if (i_out.send_dbid) begin
        dbid_op_r  <= i_out.dbid_op;
        dbid_err_r <= i_out.resp_err;
      end
    end
  end

  // Keep the early Comp apart, because later outcomes of the flow overwrite the
  // completion fields before a stalled RSP channel takes it
  always_ff @(posedge i_clk) begin
    if (i_effective && i_out.comp_now) begin
      early_resp_r <= i_out.resp;
      early_err_r  <= i_out.resp_err;
    end
  end

  // Queue the responses and the data send
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dbid_pend_r <= 1'b0;
      comp_pend_r <= 1'b0;
      cdata_pend_r <= 1'b0;
      cdata_busy_r <= 1'b0;
      rsp_busy_r <= 1'b0;
      comp_done_r <= 1'b0;
      dbid_done_r <= 1'b0;
      early_pend_r <= 1'b0;
      early_given_r <= 1'b0;
      to_stash_r <= 1'b0;
    end else if (i_alloc) begin
      dbid_pend_r <= alloc_err && (has_wdata(i_alloc_req.opcode) || alloc_dvm);
      comp_pend_r <= alloc_err && alloc_dvm;
      cdata_pend_r <= 1'b0;
      cdata_busy_r <= 1'b0;
      rsp_busy_r <= 1'b0;
      comp_done_r <= 1'b0;
      dbid_done_r <= 1'b0;
      early_pend_r <= 1'b0;
      early_given_r <= 1'b0;
      to_stash_r <= 1'b0;
    end else begin
      if ((i_effective && i_out.send_dbid) || i_absorb_dbid || (i_err_start && i_wdata_op)) begin
        dbid_pend_r <= 1'b1;
      end else if (i_rsp_load && dbid_pend_r) begin
        dbid_pend_r <= 1'b0;
      end
      if (i_effective && i_out.comp_now) begin
        early_pend_r  <= 1'b1;
        early_given_r <= 1'b1;
      end else if (i_rsp_load && !dbid_pend_r) begin
        early_pend_r <= 1'b0;
      end
      if (i_comp_now || i_absorb_comp) begin
        comp_pend_r <= 1'b1;
      end else if (i_rsp_load && !dbid_pend_r && !early_pend_r) begin
        comp_pend_r <= 1'b0;
      end
      if (i_send_load || (i_rsp_load && (!dbid_pend_r || dbid_op_r == RSP_COMP_DBID_RESP))) begin
        comp_done_r <= 1'b1;
      end
      if (i_rsp_load && dbid_pend_r) begin
        dbid_done_r <= 1'b1;
      end
      rsp_busy_r <= (rsp_busy_r && !i_rsp_done) || i_rsp_load;
      if ((i_cdata_now && !i_send_load) || i_absorb_cdata) begin
        cdata_pend_r <= 1'b1;
      end else if (i_send_load) begin
        cdata_pend_r <= 1'b0;
      end
      cdata_busy_r <= (cdata_busy_r && !i_send_done) || i_send_load;

      // Address the CompData of the outcome to the stash target where it says so
      if (i_err_start || i_absorb_cdata) begin
        to_stash_r <= 1'b0;
      end else if (i_effective) begin
        to_stash_r <= i_out.to_stash;
      end
    end
  end

  // Take each CompAck once: the requester's where its request asked for one, and
  // the stash target's once CompData has been addressed to it
  assign ack_ok = i_ack_en && i_live && i_exp_ack && (i_ack_src == i_src_id) && !ack_got_r;
  assign stash_ack_ok = i_ack_en && i_live && stash_ack_exp_r && (i_ack_src == i_stash_nid) &&
      !stash_ack_got_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_got_r <= 1'b0;
      stash_ack_exp_r <= 1'b0;
      stash_ack_got_r <= 1'b0;
    end else if (i_alloc) begin
      ack_got_r <= 1'b0;
      stash_ack_exp_r <= 1'b0;
      stash_ack_got_r <= 1'b0;
    end else begin
      if (ack_ok) begin
        ack_got_r <= 1'b1;
      end
      if (i_effective && i_out.to_stash) begin
        stash_ack_exp_r <= 1'b1;
      end
      if (stash_ack_ok && !ack_ok) begin
        stash_ack_got_r <= 1'b1;
      end
    end
  end

  assign o_ack_wait = (i_exp_ack && !ack_got_r) || (stash_ack_exp_r && !stash_ack_got_r);
  assign o_ack_stray = i_ack_en && !ack_ok && !stash_ack_ok;

  // Nothing completes the requester yet
  assign o_owe = !comp_done_r && !cdata_pend_r && !cdata_busy_r && !comp_pend_r && !early_pend_r &&
      !(dbid_pend_r && dbid_op_r == RSP_COMP_DBID_RESP);

  assign o_dbid_pend = dbid_pend_r;
  assign o_dbid_done = dbid_done_r;
  assign o_comp_pend = comp_pend_r || early_pend_r;
  assign o_cdata_pend = cdata_pend_r;
  assign o_cdata_busy = cdata_busy_r;
  assign o_rsp_busy = rsp_busy_r;

  // Response to the requester; DBIDResp goes ahead of Comp. A pending response or
  // send keeps the entry live, so the wants come straight from their registers.
  assign o_rsp_want = dbid_pend_r || comp_pend_r || early_pend_r;
  always_comb begin
    o_rsp = '0;
    o_rsp.qos = i_qos;
    o_rsp.tgt_id = i_src_id;
    o_rsp.txn_id = i_txn_id;
    o_rsp.dbid = TXN_TRK_BASE | txn_id_t'(SELF);
    if (dbid_pend_r) begin
      o_rsp.opcode = dbid_op_r;
      o_rsp.resp_err = dbid_err_r;
      o_rsp.resp = RESP_I;
    end else if (early_pend_r) begin
      o_rsp.opcode = RSP_COMP;
      o_rsp.resp_err = early_err_r;
      o_rsp.resp = early_resp_r;
    end else begin
      o_rsp.opcode = RSP_COMP;
      o_rsp.resp_err = resp_err_r;
      o_rsp.resp = resp_r;
    end
  end

  // CompData send from the entry's line, zeros in the error flow
  assign o_send_want = cdata_pend_r;
  always_comb begin
    o_send = '0;
    o_send.tag = owner_t'(SELF);
    o_send.line = i_line;
    o_send.zero = i_err_flow;
    o_send.release_line = !i_err_flow;
    o_send.tgt_id = to_stash_r ? i_stash_nid : i_src_id;
    o_send.txn_id = to_stash_r ? (TXN_TRK_BASE | txn_id_t'(SELF)) : i_txn_id;
    o_send.opcode = DAT_COMP_DATA;
    o_send.resp = resp_r;
    o_send.resp_err = resp_err_r;
    o_send.dbid = TXN_TRK_BASE | txn_id_t'(SELF);
    o_send.use_line_be = 1'b0;
  end

  // Fields this unit does not use
  logic unused_fields;
  assign unused_fields = ^{i_alloc_req, i_out};

  // Assertions
  a_one_send_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_send_load |-> !cdata_busy_r);

  a_send_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_send_done |-> cdata_busy_r);

  a_rsp_load_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rsp_load |-> dbid_pend_r || comp_pend_r || early_pend_r);

  a_early_comp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_effective && i_out.comp_now |-> !early_pend_r && !comp_done_r)
  else $error("second early Comp for one request");

  a_no_comp_after_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_comp_now |-> !early_given_r)
  else $error("Comp of a flow whose requester already has its early Comp");

  a_stash_send_addressed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_send_load && to_stash_r |-> !i_err_flow && stash_ack_exp_r);

endmodule
