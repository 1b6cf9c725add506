// DVM broadcast against its mutant M45

module ehn_dvm_cast_m45_fv
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input node_id_t i_node_id,
    input node_id_t i_rnf_base,
    input node_id_t i_rni_base,
    input logic i_start,
    input txn_id_t i_start_id,
    input node_id_t i_start_src,
    input logic [QOS_W-1:0] i_start_qos,
    input logic [DVM_PART_W-1:0] i_start_part1,
    input logic [DVM_PART_W-1:0] i_start_part2,
    input logic [NUM_RN-1:0] i_start_targets,
    input rn_idx_t i_start_first,
    input logic i_stop,
    input logic i_snp_valid,
    input snp_flit_t i_snp,
    input logic i_txsnp_ready
);

  typedef logic [NUM_RN-1:0] rn_vec_t;

  // Outputs of each copy
  typedef struct packed {
    logic busy;
    logic finish;
    rn_vec_t got;
    rn_vec_t todo;
    logic snp_ready;
    logic txsnp_valid;
    snp_flit_t txsnp;
  } cast_out_t;

  cast_out_t gold;
  cast_out_t mutant;

  ehn_dvm_cast u_gold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_node_id      (i_node_id),
      .i_rnf_base     (i_rnf_base),
      .i_rni_base     (i_rni_base),
      .i_start        (i_start),
      .i_start_id     (i_start_id),
      .i_start_src    (i_start_src),
      .i_start_qos    (i_start_qos),
      .i_start_part1  (i_start_part1),
      .i_start_part2  (i_start_part2),
      .i_start_targets(i_start_targets),
      .i_start_first  (i_start_first),
      .i_stop         (i_stop),
      .o_busy         (gold.busy),
      .o_finish       (gold.finish),
      .o_got          (gold.got),
      .o_todo         (gold.todo),
      .i_snp_valid    (i_snp_valid),
      .i_snp          (i_snp),
      .o_snp_ready    (gold.snp_ready),
      .o_txsnp_valid  (gold.txsnp_valid),
      .o_txsnp        (gold.txsnp),
      .i_txsnp_ready  (i_txsnp_ready)
  );

  ehn_dvm_cast_m45 u_mutant (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_node_id      (i_node_id),
      .i_rnf_base     (i_rnf_base),
      .i_rni_base     (i_rni_base),
      .i_start        (i_start),
      .i_start_id     (i_start_id),
      .i_start_src    (i_start_src),
      .i_start_qos    (i_start_qos),
      .i_start_part1  (i_start_part1),
      .i_start_part2  (i_start_part2),
      .i_start_targets(i_start_targets),
      .i_start_first  (i_start_first),
      .i_stop         (i_stop),
      .o_busy         (mutant.busy),
      .o_finish       (mutant.finish),
      .o_got          (mutant.got),
      .o_todo         (mutant.todo),
      .i_snp_valid    (i_snp_valid),
      .i_snp          (i_snp),
      .o_snp_ready    (mutant.snp_ready),
      .o_txsnp_valid  (mutant.txsnp_valid),
      .o_txsnp        (mutant.txsnp),
      .i_txsnp_ready  (i_txsnp_ready)
  );

  // Registers of each copy. The proof script ties these wires to both copies
  // after flattening.
  wire peek_gold_active;
  wire peek_gold_flit_valid;
  wire peek_gold_flit_part2;
  wire peek_gold_hold;
  wire peek_gold_hold_dvm;
  wire peek_gold_last_dvm;
  wire peek_gold_snp_wait;
  wire rn_vec_t peek_gold_todo;
  wire rn_vec_t peek_gold_got;
  wire txn_id_t peek_gold_id;
  wire node_id_t peek_gold_src;
  wire [QOS_W-1:0] peek_gold_qos;
  wire [DVM_PART_W-1:0] peek_gold_part1;
  wire [DVM_PART_W-1:0] peek_gold_part2;
  wire snp_flit_t peek_gold_flit;
  wire rn_idx_t peek_gold_flit_target;
  wire peek_mutant_active;
  wire peek_mutant_flit_valid;
  wire peek_mutant_flit_part2;
  wire peek_mutant_hold;
  wire peek_mutant_hold_dvm;
  wire peek_mutant_last_dvm;
  wire peek_mutant_snp_wait;
  wire rn_vec_t peek_mutant_todo;
  wire rn_vec_t peek_mutant_got;
  wire txn_id_t peek_mutant_id;
  wire node_id_t peek_mutant_src;
  wire [QOS_W-1:0] peek_mutant_qos;
  wire [DVM_PART_W-1:0] peek_mutant_part1;
  wire [DVM_PART_W-1:0] peek_mutant_part2;
  wire snp_flit_t peek_mutant_flit;
  wire rn_idx_t peek_mutant_flit_target;
  wire rn_idx_t peek_gold_pick;
  wire rn_idx_t peek_mutant_pick;

  logic regs_same;

  assign regs_same = peek_gold_active == peek_mutant_active &&
      peek_gold_flit_valid == peek_mutant_flit_valid &&
      peek_gold_flit_part2 == peek_mutant_flit_part2 &&
      peek_gold_hold == peek_mutant_hold &&
      peek_gold_hold_dvm == peek_mutant_hold_dvm &&
      peek_gold_last_dvm == peek_mutant_last_dvm &&
      peek_gold_snp_wait == peek_mutant_snp_wait &&
      peek_gold_todo == peek_mutant_todo &&
      peek_gold_got == peek_mutant_got &&
      peek_gold_id == peek_mutant_id &&
      peek_gold_src == peek_mutant_src &&
      peek_gold_qos == peek_mutant_qos &&
      peek_gold_part1 == peek_mutant_part1 &&
      peek_gold_part2 == peek_mutant_part2 &&
      peek_gold_flit == peek_mutant_flit &&
      peek_gold_flit_target == peek_mutant_flit_target;

  // Start in reset, with both copies in the same power-up state
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (regs_same);
    end
  end

  // Outputs and registers match in every cycle
  always_comb begin
    if (started_r) begin
      f_outputs : assert (gold == mutant);
      f_regs : assert (regs_same);
    end
  end

  // Reach a cycle in which the two searches differ
  always_comb begin
    if (started_r) begin
      c_differs : cover (peek_gold_pick != peek_mutant_pick);
    end
  end

endmodule
