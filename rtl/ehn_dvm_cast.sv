// DVM broadcast and SNP share

module ehn_dvm_cast
  import ehn_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  node_id_t                   i_node_id,
    input  node_id_t                   i_rnf_base,
    input  node_id_t                   i_rni_base,
    input  logic                       i_start,
    input  txn_id_t                    i_start_id,
    input  node_id_t                   i_start_src,
    input  logic      [     QOS_W-1:0] i_start_qos,
    input  logic      [DVM_PART_W-1:0] i_start_part1,
    input  logic      [DVM_PART_W-1:0] i_start_part2,
    input  logic      [    NUM_RN-1:0] i_start_targets,
    input  rn_idx_t                    i_start_first,
    input  logic                       i_stop,
    output logic                       o_busy,
    output logic                       o_finish,
    output logic      [    NUM_RN-1:0] o_got,
    output logic      [    NUM_RN-1:0] o_todo,
    input  logic                       i_snp_valid,
    input  snp_flit_t                  i_snp,
    output logic                       o_snp_ready,
    output logic                       o_txsnp_valid,
    output snp_flit_t                  o_txsnp,
    input  logic                       i_txsnp_ready
);

  typedef logic [NUM_RN-1:0] rn_vec_t;

  // Lowest set bit of a target mask
  function automatic rn_idx_t first_index(input rn_vec_t mask);
    rn_idx_t index;
    index = '0;
    for (int i = NUM_RN - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = RN_IDX_W'(i);
      end
    end
    return index;
  endfunction

  // Node ID of a target: caching requesters first, then I/O requesters
  function automatic node_id_t node_of(input rn_idx_t index, input node_id_t rnf_base,
                                       input node_id_t rni_base);
    if (32'(index) < NUM_RNF) begin
      return rnf_base + NODE_ID_W'(index);
    end
    return rni_base + NODE_ID_W'(index - RN_IDX_W'(NUM_RNF));
  endfunction

  // Operation under broadcast
  logic active_r;
  txn_id_t id_r;
  node_id_t src_r;
  logic [QOS_W-1:0] qos_r;
  logic [DVM_PART_W-1:0] part1_r;
  logic [DVM_PART_W-1:0] part2_r;
  rn_vec_t todo_r;
  rn_vec_t todo_nxt;
  rn_vec_t got_r;
  rn_vec_t got_nxt;

  // Flit offered to SNP TX
  logic flit_valid_r;
  logic flit_valid_nxt;
  snp_flit_t flit_r;
  snp_flit_t flit_nxt;
  logic flit_part2_r;
  logic flit_part2_nxt;
  rn_idx_t flit_target_r;
  rn_idx_t flit_target_nxt;

  // SNP share
  logic grant_dvm;
  logic hold_r;
  logic hold_dvm_r;
  logic last_dvm_r;
  logic snp_wait_r;
  logic fire;

  logic load;
  logic part2_next;
  logic more;
  rn_idx_t pick;
  rn_vec_t pick_bit;
  rn_idx_t next_target;
  rn_vec_t next_todo;

  // Choose between the two sources flit by flit, from registers alone. The
  // snoop engine's valid arrives late, so it reaches the choice only through
  // snp_wait_r: a coherent snoop that found the channel taken by a DVM flit
  // gets the next flit. A flit offered and not taken keeps the channel, so the
  // payload holds until ready.
  always_comb begin
    if (hold_r) begin
      grant_dvm = hold_dvm_r;
    end else begin
      grant_dvm = flit_valid_r && !(last_dvm_r && snp_wait_r);
    end
  end

  assign o_txsnp_valid = grant_dvm || i_snp_valid;
  assign o_txsnp = grant_dvm ? flit_r : i_snp;
  assign o_snp_ready = !grant_dvm && i_txsnp_ready && i_rst_n;
  assign fire = grant_dvm && i_txsnp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      hold_dvm_r <= 1'b0;
      last_dvm_r <= 1'b0;
      snp_wait_r <= 1'b0;
    end else begin
      hold_r <= o_txsnp_valid && !i_txsnp_ready;
      hold_dvm_r <= grant_dvm;
      snp_wait_r <= i_snp_valid && !o_snp_ready;
      if (o_txsnp_valid && i_txsnp_ready) begin
        last_dvm_r <= grant_dvm;
      end
    end
  end

  // Step the flit register: part 2 follows part 1 to the same target, then the
  // next target in index order. An operation told to stop completes the pair
  // that it has started and sends no further part 1.
  assign load = !flit_valid_r || fire;
  assign part2_next = flit_valid_r && !flit_part2_r;
  assign more = (todo_r != '0) && !i_stop;
  assign o_finish = active_r && load && !part2_next && !more;

  // A new operation comes with its first target already found, which keeps
  // the search off the start of a broadcast
  assign pick = first_index(todo_r);
  assign pick_bit = rn_vec_t'(1) << pick;
  assign next_target = i_start ? i_start_first : pick;
  assign next_todo = i_start ? (i_start_targets & ~(rn_vec_t'(1) << i_start_first)) :
      (todo_r & ~pick_bit);

  always_comb begin
    flit_valid_nxt = flit_valid_r;
    flit_nxt = flit_r;
    flit_part2_nxt = flit_part2_r;
    flit_target_nxt = flit_target_r;
    todo_nxt = todo_r;
    got_nxt = got_r;

    if (fire && flit_part2_r) begin
      got_nxt[flit_target_r] = 1'b1;
    end

    if (load) begin
      if (part2_next) begin
        flit_nxt.addr  = {part2_r, 1'b1};
        flit_part2_nxt = 1'b1;
      end else if (i_start || (active_r && more)) begin
        flit_valid_nxt = 1'b1;
        flit_part2_nxt = 1'b0;
        flit_target_nxt = next_target;
        todo_nxt = next_todo;
        flit_nxt = '0;
        flit_nxt.qos = i_start ? i_start_qos : qos_r;
        flit_nxt.tgt_id = node_of(next_target, i_rnf_base, i_rni_base);
        flit_nxt.src_id = i_node_id;
        flit_nxt.txn_id = i_start ? i_start_id : id_r;
        flit_nxt.fwd_nid = i_start ? i_start_src : src_r;
        flit_nxt.opcode = SNP_DVM_OP;
        flit_nxt.addr = {i_start ? i_start_part1 : part1_r, 1'b0};
      end else begin
        flit_valid_nxt = 1'b0;
      end
    end

    if (i_start) begin
      got_nxt = '0;
    end
  end

  // Keep the operation for its later targets
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      id_r <= i_start_id;
      src_r <= i_start_src;
      qos_r <= i_start_qos;
      part1_r <= i_start_part1;
      part2_r <= i_start_part2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      flit_valid_r <= 1'b0;
      flit_part2_r <= 1'b0;
      todo_r <= '0;
      got_r <= '0;
    end else begin
      active_r <= i_start || (active_r && !o_finish);
      flit_valid_r <= flit_valid_nxt;
      flit_part2_r <= flit_part2_nxt;
      todo_r <= todo_nxt;
      got_r <= got_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    flit_r <= flit_nxt;
    flit_target_r <= flit_target_nxt;
  end

  assign o_busy = active_r;
  assign o_got  = got_r;
  assign o_todo = todo_r;

  // Assertions
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r || o_finish)
  else $error("broadcast started while another was running");

  a_start_has_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> i_start_targets[i_start_first] &&
                   (i_start_targets & ((rn_vec_t'(1) << i_start_first) - 1'b1)) == '0)
  else $error("broadcast started with no target, or not at its first target");

  a_flit_in_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flit_valid_r |-> active_r)
  else $error("DVM flit offered outside a broadcast");

  a_part2_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fire && !flit_part2_r |=> flit_valid_r && flit_part2_r && $stable(
      flit_target_r
  ))
  else $error("part 2 did not follow part 1 to the same target");

  a_txsnp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_txsnp_valid && !i_txsnp_ready |=> o_txsnp_valid && $stable(
      o_txsnp
  ))
  else $error("SNP flit changed before it was taken");

  a_grant_has_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_dvm |-> flit_valid_r)
  else $error("SNP TX granted to the DVM side with no flit");

  a_snp_waits_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fire && i_snp_valid && !hold_r |=> !grant_dvm || !i_snp_valid)
  else $error("coherent snoop waited behind two DVM flits");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_start, i_stop, i_snp_valid, i_txsnp_ready}
  ));

endmodule
