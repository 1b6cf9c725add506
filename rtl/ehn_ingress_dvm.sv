// DVM slot credits

module ehn_ingress_dvm
  import ehn_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_drain_req,
    input  logic       i_req_valid,
    input  logic       i_allow_retry,
    input  pcrd_type_t i_pcrd_type,
    input  rn_idx_t    i_rn,
    input  logic       i_rsp_free,
    input  logic       i_release_credit,
    input  logic       i_slot_freed,
    output logic       o_credit_alloc,
    output logic       o_new_alloc,
    output logic       o_grant_want,
    output logic       o_retry_want,
    input  logic       i_grant_fire,
    input  logic       i_retry_fire,
    output rn_idx_t    o_grant_rn,
    output logic       o_slot_live
);

  localparam int SLOT_COUNT_W = $clog2(DVM_SLOTS + 1);
  localparam logic [SLOT_COUNT_W-1:0] SLOTS = SLOT_COUNT_W'(DVM_SLOTS);

  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;

  logic credit_ok;
  logic no_retry;
  logic no_retry_wait;
  logic release_slot;
  slot_count_t open_r;
  slot_count_t open_nxt;
  slot_count_t resv_r;
  slot_count_t resv_nxt;
  slot_count_t live_r;
  slot_count_t live_nxt;
  logic head_valid;
  rn_idx_t head;
  // One class only, whose head is always ahead
  // verilator lint_off UNUSEDSIGNAL
  logic head_class;
  logic head_ahead;
  // verilator lint_on UNUSEDSIGNAL

  // Decide a legal DVMOp by the slots, as the tracker rules decide by entries. A
  // slot may be taken only while no requester waits for a DVM credit. During a
  // drain a DVMOp that may be retried is retried, so that no new operation keeps
  // the slots, and with them the drain, busy.
  assign credit_ok = !i_allow_retry && (i_pcrd_type == PCRD_DVM) && (resv_r != '0);
  assign no_retry = !i_allow_retry && !credit_ok;
  assign no_retry_wait = i_req_valid && no_retry;
  assign o_credit_alloc = i_req_valid && credit_ok;
  assign o_new_alloc = i_req_valid && !credit_ok && (open_r != '0) &&
      (no_retry || (!head_valid && !i_drain_req));
  assign o_retry_want = i_req_valid && i_allow_retry && i_rsp_free &&
      ((open_r == '0) || i_drain_req);
  assign o_grant_want = head_valid && (open_r != '0) && i_rsp_free && !i_drain_req &&
      !no_retry_wait;
  assign o_grant_rn = head;

  // Flag a slot that holds an operation. The live slots are counted apart from
  // the open and reserved ones, so that the drain's hold is a gate from registers.
  assign o_slot_live = (live_r != '0);

  // Count free slots that are not reserved, and reserved ones. An illegal DVMOp
  // sent with a DVM credit, after the DVM mode changed in a drain, hands its
  // reservation back, so no slot stays reserved for good.
  assign release_slot = i_release_credit && (resv_r != '0);

  always_comb begin
    open_nxt = open_r + slot_count_t'(i_slot_freed) + slot_count_t'(release_slot) -
        slot_count_t'(o_new_alloc) - slot_count_t'(i_grant_fire);
    resv_nxt = resv_r + slot_count_t'(i_grant_fire) - slot_count_t'(o_credit_alloc) -
        slot_count_t'(release_slot);
    live_nxt = live_r + slot_count_t'(o_new_alloc || o_credit_alloc) - slot_count_t'(i_slot_freed);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= SLOTS;
      resv_r <= '0;
      live_r <= '0;
    end else begin
      open_r <= open_nxt;
      resv_r <= resv_nxt;
      live_r <= live_nxt;
    end
  end

  // Queue one row per owed DVM credit, as for the class credits
  ehn_ingress_owed #(
      .CLASSES(1),
      .DEPTH  (NUM_RN)
  ) u_owed (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_retry      (i_retry_fire),
      .i_retry_rn   (i_rn),
      .i_retry_class(1'b0),
      .i_may_take   (1'b1),
      .o_queued     (head_valid),
      .o_ahead      (head_ahead),
      .o_grant_rn   (head),
      .o_grant_class(head_class),
      .i_grant      (i_grant_fire)
  );

  // Assertions
  a_credit_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid && !i_allow_retry |-> credit_ok)
  else $error("DVMOp without retry permission holds no reserved slot");

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(open_r) + 32'(resv_r) <= DVM_SLOTS);

  a_live_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(open_r) + 32'(resv_r) + 32'(live_r) == DVM_SLOTS);

  a_alloc_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_new_alloc |-> open_r != '0) and (o_credit_alloc |-> resv_r != '0));

  a_freed_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_freed |-> live_r != '0)
  else $error("DVM slot freed while none is live");

  a_no_grant_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_req |-> !i_grant_fire);

  a_retry_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_drain_req && i_req_valid && i_allow_retry |->
                   !o_new_alloc && (!i_rsp_free || o_retry_want))
  else $error("DVMOp with retry permission not retried in a drain");

  a_fire_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_grant_fire |-> o_grant_want) and (i_retry_fire |-> o_retry_want));

endmodule
