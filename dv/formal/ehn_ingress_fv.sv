// Ingress protocol-credit properties

module ehn_ingress_fv
  import ehn_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  cfg_t         i_cfg,
    input  logic         i_drain_req,
    input  logic         i_req_valid,
    input  req_flit_t    i_req,
    input  logic         i_retire_valid,
    input  qos_class_t   i_retire_class,
    input  logic         i_dvm_slot_freed,
    input  logic         i_dvm_rsp_valid,
    input  ingress_rsp_t i_dvm_rsp,
    input  logic         i_rsp_ready,
    input  node_id_t     i_watch_node,
    input  pcrd_type_t   i_watch_type,
    output logic         o_req_ready,
    output logic         o_alloc_valid,
    output trk_alloc_t   o_alloc,
    output logic         o_rsp_valid,
    output ingress_rsp_t o_rsp,
    output logic         o_dvm_alloc_valid,
    output logic         o_dvm_rsp_ready,
    output logic [8:0]   o_owed
);

  localparam int OWED_W = 9;
  localparam int OCC_W = TRK_ID_W + 2;
  localparam int SLOT_W = 3;

  logic req_ready;
  logic alloc_valid;
  trk_alloc_t alloc;
  logic rsp_valid;
  ingress_rsp_t rsp;
  logic dvm_alloc_valid;
  logic dvm_rsp_ready;

  ehn_ingress u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_node_id        (NODE_ID_W'(0)),
      .i_slice_idx      (4'd0),
      .i_drain_req      (i_drain_req),
      .i_req_valid      (i_req_valid),
      .i_req            (i_req),
      .o_req_ready      (req_ready),
      .o_alloc_valid    (alloc_valid),
      .o_alloc          (alloc),
      .i_retire_valid   (i_retire_valid),
      .i_retire_class   (i_retire_class),
      .o_dvm_alloc_valid(dvm_alloc_valid),
      .o_dvm_alloc      (),
      .i_dvm_slot_freed (i_dvm_slot_freed),
      .i_dvm_rsp_valid  (i_dvm_rsp_valid),
      .i_dvm_rsp        (i_dvm_rsp),
      .o_dvm_rsp_ready  (dvm_rsp_ready),
      .o_rsp_valid      (rsp_valid),
      .o_rsp            (rsp),
      .i_rsp_ready      (i_rsp_ready),
      .o_err_valid      (),
      .o_err            (),
      .o_idle           ()
  );

  assign o_req_ready = req_ready;
  assign o_alloc_valid = alloc_valid;
  assign o_alloc = alloc;
  assign o_rsp_valid = rsp_valid;
  assign o_rsp = rsp;
  assign o_dvm_alloc_valid = dvm_alloc_valid;
  assign o_dvm_rsp_ready = dvm_rsp_ready;

  // Watched (requester, credit type) pair, set in reset. The type is a class
  // or DVM.
  node_id_t watch_node_r;
  pcrd_type_t watch_type_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_node_r <= i_watch_node;
      watch_type_r <= i_watch_type;
    end
  end

  // RetryAcks sent to the pair, less the PCrdGrants sent to it
  logic rsp_sent;
  logic retry_sent;
  logic grant_sent;
  logic [OWED_W-1:0] owed_r;

  assign rsp_sent = rsp_valid && i_rsp_ready;
  assign retry_sent = rsp_sent && (rsp.opcode == RSP_RETRY_ACK) && (rsp.tgt_id == watch_node_r) &&
      (rsp.pcrd_type == watch_type_r);
  assign grant_sent = rsp_sent && (rsp.opcode == RSP_PCRD_GRANT) && (rsp.tgt_id == watch_node_r) &&
      (rsp.pcrd_type == watch_type_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + OWED_W'(retry_sent) - OWED_W'(grant_sent);
    end
  end

  assign o_owed = owed_r;

  // Credits the pair holds, entries held per class, and live DVM slots
  logic [OWED_W-1:0] credits_r;
  logic credit_used;
  logic [QOS_CLASSES-1:0][OCC_W-1:0] held_r;
  logic [SLOT_W-1:0] slots_r;
  logic req_taken;

  assign req_taken = i_req_valid && req_ready;
  assign credit_used = req_taken && !i_req.allow_retry && (i_req.src_id == watch_node_r) &&
      (i_req.pcrd_type == watch_type_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= '0;
      held_r <= '0;
      slots_r <= '0;
    end else begin
      credits_r <= credits_r + OWED_W'(grant_sent) - OWED_W'(credit_used);
      for (int c = 0; c < QOS_CLASSES; c++) begin
        held_r[c] <= held_r[c] + OCC_W'(alloc_valid && alloc.qos_class == qos_class_t'(c)) -
            OCC_W'(i_retire_valid && i_retire_class == qos_class_t'(c));
      end
      slots_r <= slots_r + SLOT_W'(dvm_alloc_valid) - SLOT_W'(i_dvm_slot_freed);
    end
  end

  logic grant_owed;

  assign grant_owed = !grant_sent || owed_r != '0;

  // Class credits owed at the ports, per type and in all
  logic class_retry;
  logic class_grant;
  logic [QOS_CLASSES-1:0][OWED_W-1:0] type_owed_r;
  logic [OWED_W+1:0] class_owed_r;
  logic [OWED_W+1:0] class_owed_nxt;

  assign class_retry = rsp_sent && (rsp.opcode == RSP_RETRY_ACK) && !rsp.pcrd_type[2];
  assign class_grant = rsp_sent && (rsp.opcode == RSP_PCRD_GRANT) && !rsp.pcrd_type[2];
  assign class_owed_nxt = class_owed_r + (OWED_W + 2)'(class_retry) - (OWED_W + 2)'(class_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      type_owed_r  <= '0;
      class_owed_r <= '0;
    end else begin
      for (int c = 0; c < QOS_CLASSES; c++) begin
        type_owed_r[c] <= type_owed_r[c] +
            OWED_W'(class_retry && rsp.pcrd_type[1:0] == qos_class_t'(c)) -
            OWED_W'(class_grant && rsp.pcrd_type[1:0] == qos_class_t'(c));
      end
      class_owed_r <= class_owed_nxt;
    end
  end

  // Credits share one order within a class, and across classes when every
  // floor is zero, because their classes may then take an entry alike
  logic floors_zero;
  logic same_order;

  assign floors_zero = (i_cfg.floor == '0);
  assign same_order = class_grant && (floors_zero || rsp.pcrd_type == watch_type_r);

  // Follow one credit owed to the watched pair from its RetryAck, with the
  // credits owed ahead of it in its order. The order holds while the owed
  // credits fit the queue, so the check ends for good once they may not.
  logic fits_r;
  logic follow_r;
  logic [OWED_W+1:0] ahead_r;
  logic follow_start;

  assign follow_start = retry_sent && !watch_type_r[2] && !follow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fits_r <= 1'b1;
      follow_r <= 1'b0;
      ahead_r <= '0;
    end else begin
      if (class_owed_nxt >= (OWED_W + 2)'(2 * NUM_RN - QOS_CLASSES - 2)) begin
        fits_r <= 1'b0;
      end
      if (follow_start) begin
        follow_r <= 1'b1;
        ahead_r  <= floors_zero ? class_owed_r : (OWED_W + 2)'(type_owed_r[watch_type_r[1:0]]);
      end else if (follow_r && same_order) begin
        if (ahead_r == '0) begin
          follow_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end
  end

  // The credit followed is the next one granted in its order once none is ahead
  logic grant_in_order;

  assign grant_in_order = !(fits_r && follow_r && same_order && ahead_r == '0) ||
      (rsp.tgt_id == watch_node_r && rsp.pcrd_type == watch_type_r);

  // Drain rule. Ingress holds the link and the class grants in a drain while
  // no DVM slot holds an operation, and grants no DVM credit in any drain.
  logic live;
  logic held;
  logic held_q_r;
  logic drain_q_r;
  logic own_sent;
  logic dvm_grant;
  logic [1:0] held_old;
  logic [1:0] held_old_r;
  logic [1:0] drain_old;
  logic [1:0] drain_old_r;
  logic last_retry_r;

  assign live = (slots_r != '0);
  assign held = i_drain_req && !live;
  assign own_sent = rsp_sent && (rsp.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT});
  assign dvm_grant = rsp_sent && (rsp.opcode == RSP_PCRD_GRANT) && rsp.pcrd_type[2];

  // Count the responses that may have entered the two response slots before
  // the hold or the drain began. The slots are empty when no response is on
  // offer, and each own response that leaves takes one of them.
  assign held_old = (held && !held_q_r) ? (rsp_valid ? 2'd2 : 2'd0) : held_old_r;
  assign drain_old = (i_drain_req && !drain_q_r) ? (rsp_valid ? 2'd2 : 2'd0) : drain_old_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_q_r <= 1'b0;
      drain_q_r <= 1'b0;
      held_old_r <= '0;
      drain_old_r <= '0;
    end else begin
      held_q_r <= held;
      drain_q_r <= i_drain_req;
      held_old_r <= (own_sent && held_old != '0) ? held_old - 1'b1 : held_old;
      drain_old_r <= (own_sent && drain_old != '0) ? drain_old - 1'b1 : drain_old;
    end
  end

  // Note AllowRetry of the request taken last, which is the one a slot is given to
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_retry_r <= 1'b0;
    end else if (req_taken) begin
      last_retry_r <= i_req.allow_retry;
    end
  end

  logic hold_no_take;
  logic hold_no_class_grant;
  logic drain_no_dvm_grant;
  logic drain_no_retry_slot;

  assign hold_no_take = !(held && req_ready);
  assign hold_no_class_grant = !(held && class_grant && held_old == '0);
  assign drain_no_dvm_grant = !(i_drain_req && dvm_grant && drain_old == '0);
  assign drain_no_retry_slot = !(i_drain_req && dvm_alloc_valid && last_retry_r);

`ifdef FORMAL
  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Configuration holds still after reset, as modes change only after a drain
  cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= i_cfg;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assume (i_cfg == cfg_r);
    end
  end

  // Only the watched pair sends without retry, and only with a credit in hand;
  // entries retire only in classes that hold one, and slots only while live
  always_comb begin
    assume (!i_req_valid || i_req.allow_retry ||
            (i_req.src_id == watch_node_r && i_req.pcrd_type == watch_type_r && credits_r != '0));
    assume (!i_retire_valid || held_r[i_retire_class] != '0);
    assume (!i_dvm_slot_freed || slots_r != '0);
  end

  // The DVM unit holds a response until it is taken
  logic dvm_rsp_wait_r;
  ingress_rsp_t dvm_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvm_rsp_wait_r <= 1'b0;
    end else begin
      dvm_rsp_wait_r <= i_dvm_rsp_valid && !dvm_rsp_ready;
    end
    dvm_rsp_r <= i_dvm_rsp;
  end

  always_comb begin
    if (!i_rst_n) begin
      assume (!i_dvm_rsp_valid);
    end
    if (dvm_rsp_wait_r) begin
      assume (i_dvm_rsp_valid && i_dvm_rsp == dvm_rsp_r);
    end
    assume (!i_dvm_rsp_valid || !(i_dvm_rsp.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT}));
  end

  // Properties as immediate assertions
  always_comb begin
    if (i_rst_n) begin
      f_grant_owed : assert (grant_owed);
      f_grant_in_order : assert (grant_in_order);
      f_hold_no_take : assert (hold_no_take);
      f_hold_no_class_grant : assert (hold_no_class_grant);
      f_drain_no_dvm_grant : assert (drain_no_dvm_grant);
      f_drain_no_retry_slot : assert (drain_no_retry_slot);
    end
  end

  // Reach a grant to the watched pair
  always_comb begin
    if (i_rst_n) begin
      c_grant : cover (grant_sent);
      c_grant_behind : cover (fits_r && follow_r && same_order && ahead_r == '0 && grant_sent &&
                              type_owed_r[watch_type_r[1:0]] > OWED_W'(1));
    end
  end

  // Reach a request taken and a class grant in a drain with a live slot, a
  // hold after the last slot of a drain frees, and a credited DVMOp given its
  // slot in a drain
  always_comb begin
    if (i_rst_n) begin
      c_live_take : cover (i_drain_req && live && req_taken);
      c_live_class_grant : cover (i_drain_req && live && class_grant);
      c_hold_after_live : cover (held && drain_q_r && !held_q_r);
      c_drain_credited_slot : cover (i_drain_req && dvm_alloc_valid && !last_retry_r);
    end
  end
`else
  // Properties
  a_grant_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_sent |-> owed_r != '0)
  else $error("PCrdGrant to node %0h type %0d without a RetryAck owed", watch_node_r, watch_type_r);

  a_grant_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_in_order)
  else $error("PCrdGrant of type %0d to node %0h passed the credit owed to node %0h", rsp.pcrd_type,
              rsp.tgt_id, watch_node_r);

  a_hold_no_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held |-> !req_ready)
  else $error("request port ready in a drain with every DVM slot free");

  a_hold_no_class_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held && class_grant |-> held_old != '0)
  else $error("class PCrdGrant sent in a drain with every DVM slot free");

  a_drain_no_dvm_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_req && dvm_grant |-> drain_old != '0)
  else $error("DVM PCrdGrant sent in a drain");

  a_drain_no_retry_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_req && dvm_alloc_valid |-> !last_retry_r)
  else $error("DVMOp with AllowRetry given a slot in a drain");
`endif

endmodule
