// Snoop engine

module ehn_snoop
  import ehn_pkg::*;
#(
    parameter bit UDP = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input node_id_t i_node_id,
    input logic i_pipe_valid,
    input snp_cmd_t i_pipe,
    output logic o_pipe_ready,
    input logic i_vb_valid,
    input snp_cmd_t i_vb,
    output logic o_vb_ready,
    output logic o_txsnp_valid,
    output snp_flit_t o_txsnp,
    input logic i_txsnp_ready,
    input logic i_rsp_valid,
    input rsp_flit_t i_rsp,
    input logic i_dat_evt_valid,
    input db_evt_t i_dat_evt,
    input db_evt_t i_dat_chk,
    output logic o_dat_chk_legal,
    input logic i_abort_valid,
    input owner_t i_abort_owner,
    input logic i_close_valid,
    input owner_t i_close_owner,
    output logic o_done_valid,
    output snp_done_t o_done,
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic o_idle
);

  localparam int QUEUE_DEPTH = 8;
  localparam int CMD_W = $bits(snp_cmd_t);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int PORT_PIPE = 0;
  localparam int PORT_VB = 1;
  localparam int PORTS = 2;

  // Prefix OR: bit i is set when any bit at or below i is set
  function automatic rnf_vec_t prefix_or(input rnf_vec_t value);
    rnf_vec_t result;
    result = value;
    for (int span = 1; span < NUM_RNF; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // Command queues
  logic [PORTS-1:0] push_ready;
  logic [PORTS-1:0] push;
  logic [PORTS-1:0] head_valid;
  logic [PORTS-1:0] pop;
  snp_cmd_t [PORTS-1:0] in_cmd;
  snp_cmd_t [PORTS-1:0] head;
  logic [PORTS-1:0][CMD_W-1:0] head_bits;
  logic [PORTS-1:0][COUNT_W-1:0] queue_count;
  logic unused_queue_count;
  logic unused_cfg;
  logic unused_rsp_fields;

  // Gathers to open
  logic [PORTS-1:0] open_valid_r;
  owner_t [PORTS-1:0] open_owner_r;
  rnf_vec_t [PORTS-1:0] open_targets_r;
  snp_op_e [PORTS-1:0] open_opcode_r;
  logic [PORTS-1:0] open_ret_valid_r;
  logic [PORTS-1:0] open_ret_all_r;
  rnf_idx_t [PORTS-1:0] open_ret_rn_r;

  // Issue
  logic hold_r;
  logic hold_port_r;
  logic last_port_r;
  logic port;
  snp_cmd_t cur;
  logic cur_valid;
  rnf_vec_t sent_r;
  rnf_vec_t sent_nxt;
  rnf_vec_t remaining;
  rnf_vec_t first;
  rnf_idx_t target;
  logic last_target;
  logic fire;
  logic cur_pop;

  // Errors
  logic rsp_err;
  rsp_flit_t rsp_err_flit;
  logic dat_err;
  logic gather_busy;
  logic [1:0] err_in_valid;
  err_rpt_t [1:0] err_in;

  assign in_cmd[PORT_PIPE] = i_pipe;
  assign in_cmd[PORT_VB] = i_vb;
  assign push[PORT_PIPE] = i_pipe_valid && o_pipe_ready;
  assign push[PORT_VB] = i_vb_valid && o_vb_ready;

  for (genvar p = 0; p < PORTS; p++) begin : g_queue
    ehn_fifo #(
        .WIDTH(CMD_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(push[p]),
        .o_push_ready(push_ready[p]),
        .i_push_data (in_cmd[p]),
        .o_pop_valid (head_valid[p]),
        .i_pop_ready (pop[p]),
        .o_pop_data  (head_bits[p]),
        .o_count     (queue_count[p])
    );

    assign head[p] = head_bits[p];
  end

  assign unused_queue_count = ^queue_count;
  assign unused_cfg = ^i_cfg;
  assign unused_rsp_fields = ^rsp_err_flit;

  // Take nothing while in reset
  assign o_pipe_ready = push_ready[PORT_PIPE] && i_rst_n;
  assign o_vb_ready = push_ready[PORT_VB] && i_rst_n;

  // Pick a port per command, alternating when both wait. A started command keeps its port.
  always_comb begin
    if (hold_r) begin
      port = hold_port_r;
    end else if (head_valid[PORT_PIPE] && head_valid[PORT_VB]) begin
      port = !last_port_r;
    end else begin
      port = head_valid[PORT_VB];
    end
  end

  assign cur = head[port];
  assign cur_valid = head_valid[port];

  // Next target in index order
  assign remaining = cur.targets & ~sent_r;
  assign first = remaining & ~(prefix_or(remaining) << 1);
  assign last_target = (remaining & ~first) == '0;

  always_comb begin
    target = '0;
    for (int k = 0; k < NUM_RNF; k++) begin
      target = target | ({RNF_IDX_W{first[k]}} & RNF_IDX_W'(k));
    end
  end

  assign o_txsnp_valid = cur_valid && (remaining != '0);
  assign fire = o_txsnp_valid && i_txsnp_ready;
  assign cur_pop = cur_valid && ((remaining == '0) || (fire && last_target));

  always_comb begin
    pop = '0;
    pop[port] = cur_pop;
  end

  // Keep a copy of the caching requesters' base, a mode register that changes
  // only while the slice is drained, so that no path runs from the registers
  // through this unit into another in one cycle
  node_id_t rnf_base_r;

  always_ff @(posedge i_clk) begin
    rnf_base_r <= i_cfg.rnf_base;
  end

  // Keep the node ID of every caching requester in a register, so that the
  // flit's target comes from the one-hot pick with no add behind it. The base
  // is a mode register and changes only while the slice is drained.
  node_id_t [NUM_RNF-1:0] rnf_node_r;
  node_id_t target_node;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_RNF; k++) begin
      rnf_node_r[k] <= rnf_base_r + NODE_ID_W'(k);
    end
  end

  always_comb begin
    target_node = '0;
    for (int k = 0; k < NUM_RNF; k++) begin
      target_node = target_node | ({NODE_ID_W{first[k]}} & rnf_node_r[k]);
    end
  end

  // Form the flit. A forwarding snoop never asks for data back, because its
  // owner sends the line to the requester, and a stash snoop only offers it.
  logic cur_fwd;
  logic cur_stash;

  assign cur_fwd = cur.opcode inside {SNP_ONCE_FWD, SNP_CLEAN_FWD, SNP_SHARED_FWD, SNP_NOT_SHARED_DIRTY_FWD,
                                      SNP_UNIQUE_FWD};
  assign cur_stash = cur.opcode inside {SNP_UNIQUE_STASH, SNP_STASH_SHARED, SNP_STASH_UNIQUE};

  always_comb begin
    o_txsnp = '0;
    o_txsnp.qos = '0;
    o_txsnp.tgt_id = target_node;
    o_txsnp.src_id = i_node_id;
    o_txsnp.txn_id = TXN_ID_W'(cur.owner);
    o_txsnp.fwd_nid = cur.fwd_nid;
    o_txsnp.fwd_txn_id = cur.fwd_txn_id;
    o_txsnp.opcode = cur.opcode;
    o_txsnp.addr = {cur.addr, 3'b000};
    o_txsnp.ret_to_src = cur.ret_valid && !cur_fwd && !cur_stash && (cur.ret_all || cur.ret_rn == target);
    o_txsnp.do_not_go_to_sd = cur.do_not_go_to_sd;
  end

  always_comb begin
    sent_nxt = sent_r;
    if (cur_pop) begin
      sent_nxt = '0;
    end else if (fire) begin
      sent_nxt = sent_r | first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      hold_port_r <= 1'b0;
      last_port_r <= 1'b0;
      sent_r <= '0;
    end else begin
      hold_r <= cur_valid && !cur_pop;
      hold_port_r <= port;
      if (cur_pop) begin
        last_port_r <= port;
      end
      sent_r <= sent_nxt;
    end
  end

  // Open the gather a cycle after the command is queued, from registers, to
  // keep the target count off the command ports. The first snoop leaves the
  // queue a cycle after the push at the earliest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= '0;
    end else begin
      open_valid_r <= push;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (push[p]) begin
        open_owner_r[p] <= in_cmd[p].owner;
        open_targets_r[p] <= in_cmd[p].targets;
        open_opcode_r[p] <= in_cmd[p].opcode;
        open_ret_valid_r[p] <= in_cmd[p].ret_valid;
        open_ret_all_r[p] <= in_cmd[p].ret_all;
        open_ret_rn_r[p] <= in_cmd[p].ret_rn;
      end
    end
  end

  // Response gather
  ehn_snoop_gather #(
      .PORTS(PORTS),
      .UDP  (UDP)
  ) u_gather (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rnf_base      (rnf_base_r),
      .i_rnf_node      (rnf_node_r),
      .i_open_valid    (open_valid_r),
      .i_open_owner    (open_owner_r),
      .i_open_targets  (open_targets_r),
      .i_open_opcode   (open_opcode_r),
      .i_open_ret_valid(open_ret_valid_r),
      .i_open_ret_all  (open_ret_all_r),
      .i_open_ret_rn   (open_ret_rn_r),
      .i_rsp_valid     (i_rsp_valid),
      .i_rsp           (i_rsp),
      .i_dat_evt_valid (i_dat_evt_valid),
      .i_dat_evt       (i_dat_evt),
      .i_dat_chk       (i_dat_chk),
      .o_dat_chk_legal (o_dat_chk_legal),
      .i_abort_valid   (i_abort_valid),
      .i_abort_owner   (i_abort_owner),
      .i_close_valid   (i_close_valid),
      .i_close_owner   (i_close_owner),
      .o_done_valid    (o_done_valid),
      .o_done          (o_done),
      .o_rsp_err       (rsp_err),
      .o_rsp_err_flit  (rsp_err_flit),
      .o_dat_err       (dat_err),
      .o_busy          (gather_busy)
  );

  // Log protocol errors, RSP first. Each error is logged, also when RSP and DAT
  // errors meet.
  always_comb begin
    err_in_valid = {dat_err, rsp_err};
    err_in = '0;
    err_in[0].sev = ERR_SEV_UNCORR;
    err_in[0].info = {
      4'h1,
      rsp_err_flit.opcode,
      1'b0,
      rsp_err_flit.src_id,
      rsp_err_flit.txn_id,
      3'b0,
      rsp_err_flit.resp_err,
      rsp_err_flit.resp
    };
    err_in[1].sev = ERR_SEV_UNCORR;
    err_in[1].info = {
      4'h2,
      i_dat_evt.opcode,
      8'b0,
      1'b0,
      i_dat_evt.owner,
      1'b0,
      i_dat_evt.data_id,
      i_dat_evt.resp_err,
      1'b0,
      i_dat_evt.resp
    };
  end

  ehn_err_merge #(
      .N(2)
  ) u_err_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(err_in_valid),
      .i_rpt  (err_in),
      .o_valid(o_err_valid),
      .o_rpt  (o_err)
  );

  assign o_idle = !head_valid[PORT_PIPE] && !head_valid[PORT_VB] && !gather_busy && !o_err_valid;

  // Assertions
  a_target_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_txsnp_valid |-> o_txsnp.tgt_id == rnf_base_r + NODE_ID_W'(target))
  else $error("snoop target node differs from the base plus the target");

  a_txsnp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_txsnp_valid && !i_txsnp_ready |=> o_txsnp_valid && $stable(
      o_txsnp
  ))
  else $error("snoop flit changed before link TX took it");

  a_pipe_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pipe_valid && !o_pipe_ready |=> i_pipe_valid && $stable(
      i_pipe
  ));

  a_vb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_vb_valid && !o_vb_ready |=> i_vb_valid && $stable(
      i_vb
  ));

  a_pipe_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pipe_valid |-> i_pipe.owner < OWNER_W'(TRK_ENTRIES));

  a_pipe_fwd_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pipe_valid && (i_pipe.opcode inside {SNP_ONCE_FWD, SNP_CLEAN_FWD, SNP_SHARED_FWD,
                                                          SNP_NOT_SHARED_DIRTY_FWD, SNP_UNIQUE_FWD}) |->
                   $onehot(
      i_pipe.targets
  ))
  else $error("forwarding snoop with other than one target");

  a_pipe_stash_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pipe_valid && (i_pipe.opcode inside {SNP_UNIQUE_STASH, SNP_STASH_SHARED,
                                                          SNP_STASH_UNIQUE}) |->
                   $onehot(
      i_pipe.targets
  ) && !i_pipe.ret_valid)
  else $error("stash snoop with other than one target, or asking for data");

  a_vb_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_vb_valid |-> i_vb.owner >= OWNER_W'(TRK_ENTRIES) &&
                   i_vb.owner < OWNER_W'(OWNERS));

  a_sent_in_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hold_r |-> (sent_r & ~cur.targets) == '0);

  a_sent_clear_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hold_r |-> sent_r == '0);

  for (genvar p = 0; p < PORTS; p++) begin : g_open_checks
    for (genvar q = 0; q < PORTS; q++) begin : g_pending
      a_open_pending :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       push[p] && open_valid_r[q] |-> in_cmd[p].owner != open_owner_r[q])
      else $error("snoop command for an owner whose gather is about to open");
    end
  end

  a_abort_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_abort_valid |-> i_abort_owner >= OWNER_W'(TRK_ENTRIES) &&
                   i_abort_owner < OWNER_W'(OWNERS));

  a_close_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_close_valid |-> i_close_owner < OWNER_W'(TRK_ENTRIES));

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_pipe_valid, i_vb_valid, i_txsnp_ready, i_rsp_valid, i_dat_evt_valid, i_abort_valid}
  ));

endmodule
