// Tracker line compare and link

module ehn_tracker_link
  import ehn_pkg::*;
  import ehn_tracker_pkg::*;
#(
    localparam int N = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // New request and its entry
    input logic i_alloc_valid,
    input trk_alloc_t i_alloc,
    input trk_id_t i_alloc_id,

    // Entries and victim buffer
    input line_addr_t i_line_addr[N],
    input entry_vec_t i_tail,
    input entry_vec_t i_absorbing,
    input entry_vec_t i_held,
    input entry_vec_t i_retire_sel,
    input entry_vec_t i_keep,
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input line_addr_t [VB_ENTRIES-1:0] i_vb_addr,
    input logic [VB_ENTRIES-1:0] i_vb_freed,

    // Resolved new entry
    output trk_id_t o_new_id,
    output pass_req_t o_fresh,
    output entry_vec_t o_set_next,
    output logic o_link,
    output logic o_line_err,
    output logic o_vb_wait,
    output vb_id_t o_vb_idx,
    output logic o_go
);

  logic alloc_ok;
  line_addr_t alloc_line;

  assign alloc_ok   = (i_alloc.err == REQ_ERR_NONE);
  assign alloc_line = line_of(i_alloc.addr);

  // Compare the new line against every chain tail and every victim entry. The
  // registered results already leave out a line that is absorbed, to keep that
  // compare off the new entry's link and issue in the next cycle. A line with no
  // tail may still be held by a cleared entry that waits behind an older one. The
  // entry of the last cycle is no tail when it completes behind an absorbed line,
  // because a clear may have come between the two compares.
  logic new_valid_r;
  trk_id_t new_id_r;
  line_addr_t new_line_r;
  entry_vec_t new_match_r;
  logic new_vb_hit_r;
  vb_id_t new_vb_idx_r;
  logic new_absorb_r;
  logic new_free_r;
  logic absorb_hit;
  pass_req_t fresh_r;
  entry_vec_t line_eq;
  entry_vec_t tail_hit;
  entry_vec_t held_hit;
  entry_vec_t match_nxt;
  logic [VB_ENTRIES-1:0] vb_hit;
  vb_id_t vb_hit_idx;
  pass_req_t fresh_nxt;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      line_eq[i] = (i_line_addr[i] == alloc_line);
      tail_hit[i] = i_tail[i] && !i_retire_sel[i] && line_eq[i] &&
          !(new_absorb_r && new_id_r == trk_id_t'(i));
      held_hit[i] = i_held[i] && line_eq[i];
    end
    if (new_valid_r && !new_absorb_r && new_line_r == alloc_line) begin
      match_nxt = entry_vec_t'(1) << new_id_r;
    end else if (tail_hit != '0) begin
      match_nxt = tail_hit;
    end else begin
      match_nxt = held_hit;
    end
    absorb_hit = ((i_absorbing & line_eq) != '0);
    vb_hit_idx = '0;
    for (int v = 0; v < VB_ENTRIES; v++) begin
      vb_hit[v] = i_vb_valid[v] && !i_vb_freed[v] && (i_vb_addr[v] == alloc_line);
      if (vb_hit[v]) begin
        vb_hit_idx = vb_id_t'(v);
      end
    end
  end

  // Form the first pass of the new entry
  always_comb begin
    fresh_nxt = '0;
    fresh_nxt.kind = PASS_REQUEST;
    fresh_nxt.trk = i_alloc_id;
    fresh_nxt.opcode = i_alloc.opcode;
    fresh_nxt.addr = alloc_line;
    fresh_nxt.rn = i_alloc.rn;
    fresh_nxt.is_rnf = i_alloc.is_rnf;
    fresh_nxt.qos_class = i_alloc.qos_class;
    fresh_nxt.exp_comp_ack = i_alloc.exp_comp_ack;
    fresh_nxt.src_id = i_alloc.src_id;
    fresh_nxt.txn_id = i_alloc.txn_id;
    fresh_nxt.excl = i_alloc.excl;
    fresh_nxt.lpid = i_alloc.lpid[0];
    fresh_nxt.size = i_alloc.size;
    fresh_nxt.offset = i_alloc.addr[LINE_OFF_W-1:0];
    fresh_nxt.atomic_op = i_alloc.atomic_op;
    fresh_nxt.stash_nid = i_alloc.stash_nid;
    fresh_nxt.stash_nid_valid = i_alloc.stash_nid_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_valid_r  <= 1'b0;
      new_match_r  <= '0;
      new_vb_hit_r <= 1'b0;
      new_absorb_r <= 1'b0;
      new_free_r   <= 1'b0;
    end else begin
      new_valid_r  <= i_alloc_valid && alloc_ok;
      new_match_r  <= (i_alloc_valid && alloc_ok && !absorb_hit) ? match_nxt : '0;
      new_vb_hit_r <= i_alloc_valid && alloc_ok && (|vb_hit);
      new_absorb_r <= i_alloc_valid && alloc_ok && absorb_hit;
      new_free_r   <= i_alloc_valid && alloc_ok && !(|vb_hit) && !absorb_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      new_id_r <= i_alloc_id;
      new_line_r <= alloc_line;
      new_vb_idx_r <= vb_hit_idx;
      fresh_r <= fresh_nxt;
    end
  end

  // Resolve the new entry: complete it through the error flow when its line is
  // absorbed, else link it behind a tail that is not retiring now. A tail that
  // only releases its chain stays live and takes the link.
  entry_vec_t pred;

  assign pred = new_match_r & ~(i_retire_sel & ~i_keep);
  assign o_link = |pred;
  assign o_vb_wait = new_vb_hit_r;
  assign o_go = new_free_r && !o_link;
  assign o_set_next = pred;
  assign o_line_err = new_absorb_r;
  assign o_new_id = new_id_r;
  assign o_vb_idx = new_vb_idx_r;
  assign o_fresh = fresh_r;

  // Fields this module does not use
  logic unused_fields;
  assign unused_fields = ^i_alloc;

  // Assertions
  a_pred_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(new_match_r));

endmodule
