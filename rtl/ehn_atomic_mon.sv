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
  slot_mask_t slot_write;

  // Compare stage
  logic compare_valid_r;
  monitor_op_e compare_op_r;
  logic compare_grant_r;
  line_addr_t compare_addr_r;
  trk_id_t compare_trk_r;
  slot_mask_t compare_onehot_r;
  slot_mask_t compare_hit;
  logic compare_same;

  // Update stage
  logic update_valid_r;
  monitor_op_e update_op_r;
  logic update_grant_r;
  line_addr_t update_addr_r;
  trk_id_t update_trk_r;
  slot_mask_t update_onehot_r;
  slot_mask_t update_hit_r;
  logic update_same_r;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_valid_r <= 1'b0;
    end else begin
      update_valid_r <= compare_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (compare_valid_r) begin
      update_op_r <= compare_op_r;
      update_grant_r <= compare_grant_r;
      update_addr_r <= compare_addr_r;
      update_trk_r <= compare_trk_r;
      update_onehot_r <= compare_onehot_r;
      update_hit_r <= compare_hit;
      update_same_r <= compare_same;
    end
  end

  // Forward the previous update into this one's hits. A set slot now holds
  // the previous line, and a clear leaves that line at most in the slot it kept.
  always_comb begin
    update_hit = update_hit_r;
    if (last_set_r) begin
      update_hit = (update_hit_r & ~last_onehot_r) | (update_same_r ? last_onehot_r : '0);
    end
    if (last_clear_r && update_same_r) begin
      update_hit = last_pass_r ? last_onehot_r : '0;
    end
  end

  // Decide
  assign own_hit = |(update_hit & update_onehot_r);
  assign pass = update_valid_r && update_op_r == MONITOR_EXCL_STORE && own_hit;
  assign set_own = update_valid_r && (update_op_r == MONITOR_EXCL_READ ||
                                      (update_op_r == MONITOR_EXCL_STORE && !own_hit));
  assign clear_line = update_valid_r && (update_op_r inside {MONITOR_CLEAR, MONITOR_UNIQUE_GRANT} ||
                                          pass || (update_op_r == MONITOR_EXCL_READ && update_grant_r));
  assign keep_own = set_own || (clear_line && update_op_r != MONITOR_CLEAR && own_hit);

  // Update the slots
  always_comb begin
    slot_valid_nxt = slot_valid_r;
    if (clear_line) begin
      slot_valid_nxt = slot_valid_r & ~(update_hit &
                                         ~((update_op_r == MONITOR_CLEAR) ? '0 : update_onehot_r));
    end
    slot_write = set_own ? update_onehot_r : '0;
    slot_valid_nxt = slot_valid_nxt | slot_write;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r <= slot_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_write[s]) begin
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
