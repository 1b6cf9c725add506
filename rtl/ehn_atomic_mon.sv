// Exclusive monitor

module ehn_atomic_mon
  import ehn_pkg::*;
#(
    parameter int SLOTS = MONITOR_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input monitor_req_t i_req,
    output logic o_valid,
    output monitor_rsp_t o_rsp
);

  typedef logic [SLOTS-1:0] slot_mask_t;

  // Slots holding a line, for the assertions
  function automatic slot_mask_t holders(
      input slot_mask_t valid, input line_addr_t [SLOTS-1:0] addr, input line_addr_t line);
    slot_mask_t mask;
    for (int s = 0; s < SLOTS; s++) begin
      mask[s] = valid[s] && addr[s] == line;
    end
    return mask;
  endfunction

  // Slots
  slot_mask_t slot_valid_r;
  slot_mask_t slot_valid_nxt;
  line_addr_t [SLOTS-1:0] slot_addr_r;

  // Compare stage
  logic compare_valid_r;
  monitor_op_e compare_op_r;
  logic compare_grant_r;
  line_addr_t compare_addr_r;
  trk_id_t compare_trk_r;
  slot_mask_t compare_onehot_r;
  slot_mask_t compare_hit;
  logic compare_same;
  logic compare_own_hit;
  logic compare_same_slot;

  // Update stage
  logic update_valid_r;
  monitor_op_e update_op_r;
  line_addr_t update_addr_r;
  trk_id_t update_trk_r;
  slot_mask_t update_onehot_r;
  slot_mask_t update_hit_r;
  logic update_same_r;
  logic update_own_hit_r;
  logic update_same_slot_r;
  logic update_read_r;
  logic update_store_r;
  logic update_clear_r;
  logic update_clear_any_r;
  slot_mask_t update_addr_write_r;
  slot_mask_t hit_if_same;
  slot_mask_t hit_if_other;
  logic own_if_same;
  logic own_if_other;
  slot_mask_t valid_if_same;
  slot_mask_t valid_if_other;
  slot_mask_t update_hit;
  logic own_hit;
  logic pass;
  logic set_own;
  logic clear_line;
  logic keep_own;

  // Effect of the previous update, which the compare of the current one missed
  logic last_set_r;
  logic last_clear_r;
  logic last_pass_r;
  slot_mask_t last_onehot_r;

  // Result
  logic rsp_valid_r;
  monitor_rsp_t rsp_r;

  // Register the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_valid_r <= 1'b0;
    end else begin
      compare_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      compare_op_r <= i_req.op;
      compare_grant_r <= i_req.grant;
      compare_addr_r <= i_req.addr;
      compare_trk_r <= i_req.trk;
      compare_onehot_r <= slot_mask_t'(1) << i_req.slot;
    end
  end

  // Compare the line against every slot and against the update in flight
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      compare_hit[s] = slot_valid_r[s] && slot_addr_r[s] == compare_addr_r;
    end
  end

  assign compare_same = update_valid_r && update_addr_r == compare_addr_r;
  assign compare_own_hit = |(compare_hit & compare_onehot_r);
  assign compare_same_slot = |(compare_onehot_r & update_onehot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_valid_r <= 1'b0;
    end else begin
      update_valid_r <= compare_valid_r;
    end
  end

  // Decode the operation and the address write a cycle ahead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_addr_write_r <= '0;
    end else begin
      update_addr_write_r <= (compare_valid_r && compare_op_r inside {MONITOR_EXCL_READ, MONITOR_EXCL_STORE}) ?
                             compare_onehot_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (compare_valid_r) begin
      update_op_r <= compare_op_r;
      update_addr_r <= compare_addr_r;
      update_trk_r <= compare_trk_r;
      update_onehot_r <= compare_onehot_r;
      update_hit_r <= compare_hit;
      update_same_r <= compare_same;
      update_own_hit_r <= compare_own_hit;
      update_same_slot_r <= compare_same_slot;
      update_read_r <= compare_op_r == MONITOR_EXCL_READ;
      update_store_r <= compare_op_r == MONITOR_EXCL_STORE;
      update_clear_r <= compare_op_r == MONITOR_CLEAR;
      update_clear_any_r <= compare_op_r inside {MONITOR_CLEAR, MONITOR_UNIQUE_GRANT} ||
                            (compare_op_r == MONITOR_EXCL_READ && compare_grant_r);
    end
  end

  // Forward the previous update into this one's hits. A set slot now holds
  // the previous line, and a clear leaves that line at most in the slot it kept.
  // Both outcomes of the line match are formed from registers, and the late
  // update_same_r only selects between them at the slot registers.
  always_comb begin
    hit_if_same = update_hit_r;
    hit_if_other = update_hit_r;
    own_if_same = update_own_hit_r;
    own_if_other = update_own_hit_r;
    if (last_set_r) begin
      hit_if_same = update_hit_r | last_onehot_r;
      hit_if_other = update_hit_r & ~last_onehot_r;
      own_if_same = update_own_hit_r || update_same_slot_r;
      own_if_other = update_own_hit_r && !update_same_slot_r;
    end
    if (last_clear_r) begin
      hit_if_same = last_pass_r ? last_onehot_r : '0;
      own_if_same = last_pass_r && update_same_slot_r;
    end
  end

  assign update_hit = update_same_r ? hit_if_same : hit_if_other;
  assign own_hit = update_same_r ? own_if_same : own_if_other;

  // Decide
  assign pass = update_valid_r && update_store_r && own_hit;
  assign set_own = update_valid_r && (update_read_r || (update_store_r && !own_hit));
  assign clear_line = update_valid_r && (update_clear_any_r || (update_store_r && own_hit));
  assign keep_own = set_own || (clear_line && !update_clear_r && own_hit);

  // Next slot flags for either outcome of the line match
  function automatic slot_mask_t next_valid(input slot_mask_t hit, input logic own);
    logic own_pass;
    logic own_set;
    logic own_clear;
    slot_mask_t drop;
    own_pass = update_store_r && own;
    own_set = update_valid_r && (update_read_r || (update_store_r && !own));
    own_clear = update_valid_r && (update_clear_any_r || own_pass);
    drop = hit & ~(update_clear_r ? '0 : update_onehot_r);
    return (slot_valid_r & ~(own_clear ? drop : '0)) | (own_set ? update_onehot_r : '0);
  endfunction

  always_comb begin
    valid_if_same = next_valid(hit_if_same, own_if_same);
    valid_if_other = next_valid(hit_if_other, own_if_other);
  end

  assign slot_valid_nxt = update_same_r ? valid_if_same : valid_if_other;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r <= slot_valid_nxt;
    end
  end

  // Write the line into the requester's slot on every exclusive access. A
  // store that passes rewrites the line its slot already holds, so the write
  // need not wait for the hit.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (update_addr_write_r[s]) begin
        slot_addr_r[s] <= update_addr_r;
      end
    end
  end

  // Remember this update for the next one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_set_r   <= 1'b0;
      last_clear_r <= 1'b0;
      last_pass_r  <= 1'b0;
    end else begin
      last_set_r   <= set_own;
      last_clear_r <= clear_line;
      last_pass_r  <= keep_own;
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_valid_r) begin
      last_onehot_r <= update_onehot_r;
    end
  end

  // Register the result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= update_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_valid_r) begin
      rsp_r.op   <= update_op_r;
      rsp_r.trk  <= update_trk_r;
      rsp_r.exok <= pass;
    end
  end

  assign o_valid = rsp_valid_r;
  assign o_rsp   = rsp_r;

  // Assertions
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_req));

  a_hit_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_valid_r |-> update_hit == holders(
      slot_valid_r, slot_addr_r, update_addr_r
  ));

  a_pass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass |=> holders(
      slot_valid_r, slot_addr_r, $past(update_addr_r)
  ) == $past(
      update_onehot_r
  ));

  a_grant_keeps_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   clear_line && update_op_r != MONITOR_CLEAR |=> holders(
      slot_valid_r, slot_addr_r, $past(update_addr_r)
  ) == ($past(
      keep_own
  ) ? $past(
      update_onehot_r
  ) : '0));

  a_clear_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   update_valid_r && update_op_r == MONITOR_CLEAR |=>
                   holders(
      slot_valid_r, slot_addr_r, $past(update_addr_r)
  ) == '0);

endmodule
