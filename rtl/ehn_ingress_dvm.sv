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
    output rn_idx_t    o_grant_rn
);

  localparam int OWED_W = TXN_ID_W + 1;
  localparam logic [OWED_W-1:0] OWED_MAX = '1;
  localparam int SLOT_COUNT_W = $clog2(DVM_SLOTS + 1);
  localparam logic [SLOT_COUNT_W-1:0] SLOTS = SLOT_COUNT_W'(DVM_SLOTS);

  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;

  logic credit_ok;
  logic no_retry;
  logic no_retry_wait;
  logic release_slot;
  slot_count_t open_r;
  slot_count_t open_nxt;
  slot_count_t resv_r;
  slot_count_t resv_nxt;
  owed_t [NUM_RN-1:0] owed_r;
  logic [NUM_RN-1:0] owed_inc;
  logic [NUM_RN-1:0] owed_dec;
  logic retry_first;
  logic grant_more;
  logic push;
  rn_idx_t push_rn;
  logic head_from_push;
  logic held_valid_r;
  rn_idx_t held_r;
  logic head_valid;
  rn_idx_t head;
  // Only the queue head and the held requester are read
  // verilator lint_off UNUSEDSIGNAL
  logic head_load;
  logic next_valid;
  rn_idx_t next;
  // verilator lint_on UNUSEDSIGNAL

  // Read one requester's owed credits. An index past the last requester reads zero.
  function automatic owed_t owed_at(input owed_t [NUM_RN-1:0] owed, input rn_idx_t rn);
    owed_t value;
    value = '0;
    for (int r = 0; r < NUM_RN; r++) begin
      value = value | (owed[r] & {OWED_W{rn == rn_idx_t'(r)}});
    end
    return value;
  endfunction

  // Decide a legal DVMOp by the slots, as the tracker rules decide by entries. A
  // slot may be taken only while no requester waits for a DVM credit.
  assign credit_ok = !i_allow_retry && (i_pcrd_type == PCRD_DVM) && (resv_r != '0);
  assign no_retry = !i_allow_retry && !credit_ok;
  assign no_retry_wait = i_req_valid && no_retry;
  assign o_credit_alloc = i_req_valid && credit_ok;
  assign o_new_alloc = i_req_valid && !credit_ok && (open_r != '0) && (no_retry || !head_valid);
  assign o_retry_want = i_req_valid && i_allow_retry && i_rsp_free &&
      ((open_r == '0) || (head_valid && i_drain_req));
  assign o_grant_want = head_valid && (open_r != '0) && i_rsp_free && !i_drain_req &&
      !no_retry_wait;
  assign o_grant_rn = head;

  // Count free slots that are not reserved, and reserved ones. An illegal DVMOp
  // sent with a DVM credit, after the DVM mode changed in a drain, hands its
  // reservation back, so no slot stays reserved for good.
  assign release_slot = i_release_credit && (resv_r != '0);

  always_comb begin
    open_nxt = open_r + slot_count_t'(i_slot_freed) + slot_count_t'(release_slot) -
        slot_count_t'(o_new_alloc) - slot_count_t'(i_grant_fire);
    resv_nxt = resv_r + slot_count_t'(i_grant_fire) - slot_count_t'(o_credit_alloc) -
        slot_count_t'(release_slot);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= SLOTS;
      resv_r <= '0;
    end else begin
      open_r <= open_nxt;
      resv_r <= resv_nxt;
    end
  end

  // Count owed credits per requester
  assign retry_first = (owed_at(owed_r, i_rn) == '0);
  assign grant_more  = (owed_at(owed_r, head) > owed_t'(1));

  always_comb begin
    for (int r = 0; r < NUM_RN; r++) begin
      owed_inc[r] = i_retry_fire && (i_rn == rn_idx_t'(r)) && (owed_r[r] != OWED_MAX);
      owed_dec[r] = i_grant_fire && (head == rn_idx_t'(r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RN; r++) begin
        if (owed_dec[r]) begin
          owed_r[r] <= owed_r[r] - 1'b1;
        end else if (owed_inc[r]) begin
          owed_r[r] <= owed_r[r] + 1'b1;
        end
      end
    end
  end

  // Queue a requester on its first DVM retry and again after a grant while more
  // are owed. The push is held for a cycle, as for the class queues.
  assign push = (i_retry_fire && retry_first) || (i_grant_fire && grant_more);
  assign push_rn = i_grant_fire ? head : i_rn;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else begin
      held_valid_r <= push && !head_from_push;
    end
  end

  always_ff @(posedge i_clk) begin
    held_r <= push_rn;
  end

  ehn_ingress_queue #(
      .WIDTH(RN_IDX_W),
      .DEPTH(NUM_RN)
  ) u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push          (push),
      .i_push_data     (push_rn),
      .i_held_valid    (held_valid_r),
      .i_held          (held_r),
      .o_head_from_push(head_from_push),
      .i_pop           (i_grant_fire),
      .o_head_valid    (head_valid),
      .o_head          (head),
      .o_head_load     (head_load),
      .o_next_valid    (next_valid),
      .o_next          (next)
  );

  // Assertions
  a_credit_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid && !i_allow_retry |-> credit_ok)
  else $error("DVMOp without retry permission holds no reserved slot");

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(open_r) + 32'(resv_r) <= DVM_SLOTS);

  a_alloc_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_new_alloc |-> open_r != '0) and (o_credit_alloc |-> resv_r != '0));

  a_freed_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_slot_freed |-> 32'(open_r) + 32'(resv_r) < DVM_SLOTS)
  else $error("DVM slot freed while none is live");

  a_no_grant_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_req |-> !i_grant_fire);

  a_fire_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_grant_fire |-> o_grant_want) and (i_retry_fire |-> o_retry_want));

  a_owed_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retry_fire |-> owed_at(
      owed_r, i_rn
  ) != OWED_MAX)
  else $error("owed DVM credit count full, a retried DVMOp would get no credit");

  a_queued_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> owed_at(
      owed_r, head
  ) != '0);

endmodule
