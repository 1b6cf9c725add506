// DVM slot order properties

`ifndef FORMAL
// DVM unit with its slot phases, ring ends and frees brought out. The proof
// reads it with the RTL.
module ehn_dvm_probe
  import ehn_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  node_id_t                           i_node_id,
    input  cfg_t                               i_cfg,
    input  logic                               i_alloc_valid,
    input  dvm_alloc_t                         i_alloc,
    output logic                               o_slot_freed,
    output logic                               o_rsp_valid,
    output ingress_rsp_t                       o_rsp,
    input  logic                               i_rsp_ready,
    input  logic                               i_rsp_valid,
    input  rsp_flit_t                          i_rsp,
    input  logic                               i_dat_valid,
    input  dat_flit_t                          i_dat,
    input  logic                               i_snp_valid,
    input  snp_flit_t                          i_snp,
    output logic                               o_snp_ready,
    output logic                               o_txsnp_valid,
    output snp_flit_t                          o_txsnp,
    input  logic                               i_txsnp_ready,
    output logic         [ DVM_SLOTS-1:0][2:0] o_phase,
    output logic         [DVM_SLOT_W-1:0]      o_head,
    output logic         [DVM_SLOT_W-1:0]      o_tail,
    output logic                               o_free,
    output logic         [ DVM_SLOTS-1:0]      o_expire
);

  ehn_dvm u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_node_id    (i_node_id),
      .i_cfg        (i_cfg),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc      (i_alloc),
      .o_slot_freed (o_slot_freed),
      .o_rsp_valid  (o_rsp_valid),
      .o_rsp        (o_rsp),
      .i_rsp_ready  (i_rsp_ready),
      .i_rsp_valid  (i_rsp_valid),
      .i_rsp        (i_rsp),
      .i_dat_valid  (i_dat_valid),
      .i_dat        (i_dat),
      .i_snp_valid  (i_snp_valid),
      .i_snp        (i_snp),
      .o_snp_ready  (o_snp_ready),
      .o_txsnp_valid(o_txsnp_valid),
      .o_txsnp      (o_txsnp),
      .i_txsnp_ready(i_txsnp_ready),
      .o_err_valid  (),
      .o_err        (),
      .o_idle       ()
  );

  for (genvar s = 0; s < DVM_SLOTS; s++) begin : g_tap
    assign o_phase[s] = u_dut.phase_r[s];
  end

  assign o_head   = u_dut.head;
  assign o_tail   = u_dut.tail;
  assign o_free   = u_dut.free;
  assign o_expire = u_dut.expire;

endmodule
`endif

// Properties over the ports and slot phases. The checker keeps its own ring of
// operations in the order they were allocated, and its own view of each one's
// beat, flits, answers and Comp, taken from the ports as the specification
// states them.
module ehn_dvm_fv
  import ehn_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  cfg_t                               i_cfg,
    input  logic                               i_alloc_valid,
    input  dvm_alloc_t                         i_alloc,
    input  logic                               i_slot_freed,
    input  logic                               i_rsp_out_valid,
    input  ingress_rsp_t                       i_rsp_out,
    input  logic                               i_rsp_out_ready,
    input  logic                               i_rsp_valid,
    input  rsp_flit_t                          i_rsp,
    input  logic                               i_dat_valid,
    input  dat_flit_t                          i_dat,
    input  logic                               i_txsnp_valid,
    input  snp_flit_t                          i_txsnp,
    input  logic                               i_txsnp_ready,
    input  logic         [ DVM_SLOTS-1:0][2:0] i_phase,
    input  logic         [DVM_SLOT_W-1:0]      i_head,
    input  logic         [DVM_SLOT_W-1:0]      i_tail,
    input  logic                               i_free,
    input  logic         [ DVM_SLOTS-1:0]      i_expire,
    output logic         [  DVM_SLOT_W:0]      o_free_count,
    output logic                               o_sync_behind
);

  // Slot phase encoding of the RTL
  localparam logic [2:0] PHASE_FREE = 3'd0;
  localparam logic [2:0] PHASE_DONE = 3'd5;

  typedef logic [NUM_RN-1:0] rn_vec_t;
  typedef logic [DVM_SLOT_W-1:0] slot_t;

  // Target index of a node, valid when in range
  function automatic logic target_of(input node_id_t node, input cfg_t cfg, output rn_idx_t index);
    node_id_t rnf_offset;
    node_id_t rni_offset;
    rnf_offset = node - cfg.rnf_base;
    rni_offset = node - cfg.rni_base;
    index = '0;
    if (32'(rnf_offset) < NUM_RNF) begin
      index = RN_IDX_W'(rnf_offset);
      return 1'b1;
    end
    if (32'(rni_offset) < NUM_RNI) begin
      index = RN_IDX_W'(NUM_RNF) + RN_IDX_W'(rni_offset);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Operations in allocation order
  slot_t alloc_ptr_r;
  slot_t free_ptr_r;
  logic [DVM_SLOT_W:0] free_count_r;
  logic [DVM_SLOTS-1:0] live_r;
  logic [DVM_SLOTS-1:0] gen_r;
  node_id_t [DVM_SLOTS-1:0] src_r;
  logic [DVM_SLOTS-1:0][2:0] kind_r;
  rn_vec_t [DVM_SLOTS-1:0] targets_r;
  logic [DVM_SLOTS-1:0] beat_r;
  logic [DVM_SLOTS-1:0] poison_r;
  rn_vec_t [DVM_SLOTS-1:0] got_r;
  rn_vec_t [DVM_SLOTS-1:0] answered_r;
  logic [DVM_SLOTS-1:0] comp_r;
  logic [DVM_SLOTS-1:0] expired_r;
  logic free_r;

  // Decode the port events
  slot_t dat_slot;
  slot_t rsp_slot;
  slot_t snp_slot;
  slot_t comp_slot;
  logic beat_take;
  logic snp_fire;
  logic snp_target_ok;
  rn_idx_t snp_target;
  logic answer_target_ok;
  rn_idx_t answer_target;
  logic answer_take;
  logic comp_fire;

  assign dat_slot = i_dat.txn_id[DVM_SLOT_W-1:0];
  assign rsp_slot = i_rsp.txn_id[DVM_SLOT_W-1:0];
  assign snp_slot = i_txsnp.txn_id[DVM_SLOT_W-1:0];
  assign comp_slot = i_rsp_out.dbid[DVM_SLOT_W-1:0];

  assign beat_take = i_dat_valid && live_r[dat_slot] && !beat_r[dat_slot] &&
      !expired_r[dat_slot] && gen_r[dat_slot] == i_dat.txn_id[DVM_SLOT_W] &&
      i_dat.src_id == src_r[dat_slot];
  assign snp_fire = i_txsnp_valid && i_txsnp_ready && i_txsnp.opcode == SNP_DVM_OP;

  always_comb begin
    snp_target_ok = target_of(i_txsnp.tgt_id, i_cfg, snp_target);
    answer_target_ok = target_of(i_rsp.src_id, i_cfg, answer_target);
  end

  assign answer_take = i_rsp_valid && answer_target_ok && live_r[rsp_slot] &&
      gen_r[rsp_slot] == i_rsp.txn_id[DVM_SLOT_W] && got_r[rsp_slot][answer_target] &&
      !answered_r[rsp_slot][answer_target];
  assign comp_fire = i_rsp_out_valid && i_rsp_out_ready && i_rsp_out.opcode == RSP_COMP;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      free_ptr_r <= '0;
      free_count_r <= (DVM_SLOT_W + 1)'(DVM_SLOTS);
      live_r <= '0;
      gen_r <= '1;
      beat_r <= '0;
      poison_r <= '0;
      comp_r <= '0;
      expired_r <= '0;
      free_r <= 1'b0;
      for (int s = 0; s < DVM_SLOTS; s++) begin
        got_r[s] <= '0;
        answered_r[s] <= '0;
        src_r[s] <= '0;
        kind_r[s] <= '0;
        targets_r[s] <= '0;
      end
    end else begin
      free_r <= i_free;
      free_count_r <= free_count_r + (DVM_SLOT_W + 1)'(i_slot_freed) -
          (DVM_SLOT_W + 1)'(i_alloc_valid);
      if (beat_take) begin
        beat_r[dat_slot]   <= 1'b1;
        poison_r[dat_slot] <= i_dat.poison[0];
      end
      if (snp_fire && snp_target_ok && i_txsnp.addr[0]) begin
        got_r[snp_slot][snp_target] <= 1'b1;
      end
      if (answer_take) begin
        answered_r[rsp_slot][answer_target] <= 1'b1;
      end
      if (comp_fire) begin
        comp_r[comp_slot] <= 1'b1;
      end
      expired_r <= expired_r | (i_expire & live_r);
      if (i_free) begin
        live_r[free_ptr_r] <= 1'b0;
        free_ptr_r <= free_ptr_r + 1'b1;
      end
      if (i_alloc_valid) begin
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
        live_r[alloc_ptr_r] <= 1'b1;
        gen_r[alloc_ptr_r] <= !gen_r[alloc_ptr_r];
        src_r[alloc_ptr_r] <= i_alloc.src_id;
        kind_r[alloc_ptr_r] <= i_alloc.part1[2:0];
        targets_r[alloc_ptr_r] <= {i_cfg.dvm_rnd_mask, i_cfg.dvm_rnf_mask} &
            ~(rn_vec_t'(1) << i_alloc.rn);
        beat_r[alloc_ptr_r] <= 1'b0;
        poison_r[alloc_ptr_r] <= 1'b0;
        got_r[alloc_ptr_r] <= '0;
        answered_r[alloc_ptr_r] <= '0;
        comp_r[alloc_ptr_r] <= 1'b0;
        expired_r[alloc_ptr_r] <= 1'b0;
      end
    end
  end

  assign o_free_count = free_count_r;

  // An operation has finished once every target has both parts and has
  // answered, once its beat makes it finish without a broadcast, or once it
  // has expired
  logic [DVM_SLOTS-1:0] finished;
  logic [DVM_SLOTS-1:0] all_answered;

  always_comb begin
    for (int s = 0; s < DVM_SLOTS; s++) begin
      all_answered[s] = got_r[s] == targets_r[s] && answered_r[s] == targets_r[s];
      finished[s] = expired_r[s] || comp_r[s] || (beat_r[s] &&
          (kind_r[s] > 3'd4 || poison_r[s] || targets_r[s] == '0 || all_answered[s]));
    end
  end

  // A Sync's first flit, and the older operations that have not finished
  logic sync_first;
  logic [DVM_SLOTS-1:0] older_open;

  assign sync_first = snp_fire && !i_txsnp.addr[0] && live_r[snp_slot] &&
      kind_r[snp_slot] == 3'd4 && got_r[snp_slot] == '0;

  always_comb begin
    for (int s = 0; s < DVM_SLOTS; s++) begin
      older_open[s] = live_r[s] && !finished[s] &&
          slot_t'(slot_t'(s) - free_ptr_r) < slot_t'(snp_slot - free_ptr_r);
    end
  end

  assign o_sync_behind = sync_first && snp_slot != free_ptr_r;

  // Comp that leaves before the operation has finished, other than by expiry
  logic comp_early;

  assign comp_early = comp_fire && !(expired_r[comp_slot] || i_expire[comp_slot] ||
                                     (beat_r[comp_slot] && (kind_r[comp_slot] > 3'd4 ||
      poison_r[comp_slot] || targets_r[comp_slot] == '0 || all_answered[comp_slot])));

  // Checks in the checker's own ring order
  logic alloc_wrong;
  logic free_wrong;
  logic pulse_wrong;

  assign alloc_wrong = i_alloc_valid && (i_tail != alloc_ptr_r || i_phase[alloc_ptr_r] != PHASE_FREE);
  assign free_wrong = i_free && (i_head != free_ptr_r || !live_r[free_ptr_r] ||
                                 !comp_r[free_ptr_r] || i_phase[free_ptr_r] != PHASE_DONE);
  assign pulse_wrong = i_slot_freed != free_r;

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      f_alloc_ring : assert (!alloc_wrong);
      f_free_ring : assert (!free_wrong);
      f_free_pulse : assert (!pulse_wrong);
      f_sync_after_older : assert (!(sync_first && older_open != '0));
      f_comp_after_answers : assert (!comp_early);
    end
  end
`else
  a_alloc_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc_wrong)
  else $error("allocation into slot %0d, want slot %0d in ring order", i_tail, alloc_ptr_r);

  a_free_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !free_wrong)
  else $error("slot %0d freed, want slot %0d once finished and its Comp sent", i_head, free_ptr_r);

  a_free_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pulse_wrong)
  else $error("slot freed without its pulse, or a pulse without a free");

  a_sync_after_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sync_first && older_open != '0))
  else
    $error("Sync in slot %0d broadcast while older slots %b were unfinished", snp_slot, older_open);

  a_comp_after_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !comp_early)
  else $error("Comp of slot %0d before the operation finished", comp_slot);
`endif

endmodule

`ifdef FORMAL
// Proof top: the unit with free inputs, three participants (caching
// requesters 0 and 1 and I/O requester 0), four requesters, and the watchdog off
module ehn_dvm_formal
  import ehn_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input node_id_t   i_node_id,
    input cfg_t       i_cfg,
    input logic       i_alloc_valid,
    input dvm_alloc_t i_alloc,
    input logic       i_rsp_ready,
    input logic       i_rsp_valid,
    input rsp_flit_t  i_rsp,
    input logic       i_dat_valid,
    input dat_flit_t  i_dat,
    input logic       i_snp_valid,
    input snp_flit_t  i_snp,
    input logic       i_txsnp_ready
);

  logic slot_freed;
  logic rsp_out_valid;
  ingress_rsp_t rsp_out;
  logic txsnp_valid;
  snp_flit_t txsnp;
  logic [DVM_SLOTS-1:0][2:0] phase;
  logic [DVM_SLOT_W-1:0] head;
  logic [DVM_SLOT_W-1:0] tail;
  logic free;
  logic [DVM_SLOTS-1:0] expire;
  logic [DVM_SLOT_W:0] free_count;
  logic sync_behind;

  ehn_dvm_probe u_probe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_node_id    (i_node_id),
      .i_cfg        (i_cfg),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc      (i_alloc),
      .o_slot_freed (slot_freed),
      .o_rsp_valid  (rsp_out_valid),
      .o_rsp        (rsp_out),
      .i_rsp_ready  (i_rsp_ready),
      .i_rsp_valid  (i_rsp_valid),
      .i_rsp        (i_rsp),
      .i_dat_valid  (i_dat_valid),
      .i_dat        (i_dat),
      .i_snp_valid  (i_snp_valid),
      .i_snp        (i_snp),
      .o_snp_ready  (),
      .o_txsnp_valid(txsnp_valid),
      .o_txsnp      (txsnp),
      .i_txsnp_ready(i_txsnp_ready),
      .o_phase      (phase),
      .o_head       (head),
      .o_tail       (tail),
      .o_free       (free),
      .o_expire     (expire)
  );

  ehn_dvm_fv u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_alloc_valid  (i_alloc_valid),
      .i_alloc        (i_alloc),
      .i_slot_freed   (slot_freed),
      .i_rsp_out_valid(rsp_out_valid),
      .i_rsp_out      (rsp_out),
      .i_rsp_out_ready(i_rsp_ready),
      .i_rsp_valid    (i_rsp_valid),
      .i_rsp          (i_rsp),
      .i_dat_valid    (i_dat_valid),
      .i_dat          (i_dat),
      .i_txsnp_valid  (txsnp_valid),
      .i_txsnp        (txsnp),
      .i_txsnp_ready  (i_txsnp_ready),
      .i_phase        (phase),
      .i_head         (head),
      .i_tail         (tail),
      .i_free         (free),
      .i_expire       (expire),
      .o_free_count   (free_count),
      .o_sync_behind  (sync_behind)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Hold the environment to the slice's: ingress allocates only into a slot
  // that it has counted free, the top level routes only the DVM range, and
  // the configuration is fixed. The snoop engine sends no SnpDVMOp. Requesters are caching requesters 0 to 2 and
  // I/O requester 0.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (i_cfg.rnf_base == 7'h00);
    assume (i_cfg.rni_base == 7'h40);
    assume (i_cfg.dvm_rnf_mask == 32'h0000_0003);
    assume (i_cfg.dvm_rnd_mask == 16'h0001);
    assume (i_cfg.wdog_limit == '0);
    assume (!i_alloc_valid || free_count != '0);
    assume (i_alloc.rn inside {6'd0, 6'd1, 6'd2, 6'd32});
    assume (i_alloc.src_id == ((i_alloc.rn == 6'd32) ? 7'h40 : NODE_ID_W'(i_alloc.rn)));
    assume (i_rsp.txn_id[TXN_ID_W-1:DVM_ID_W] == TXN_DVM_BASE[TXN_ID_W-1:DVM_ID_W]);
    assume (i_dat.txn_id[TXN_ID_W-1:DVM_ID_W] == TXN_DVM_BASE[TXN_ID_W-1:DVM_ID_W]);
    assume (i_snp.opcode != SNP_DVM_OP);
  end

  // Reach a Sync broadcast behind an older operation
  always_comb begin
    if (started_r && i_rst_n) begin
      c_sync_behind : cover (sync_behind);
    end
  end

endmodule
`endif
