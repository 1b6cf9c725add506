// Six-stage tag pipe

module ehn_tagpipe
  import ehn_pkg::*;
  import ehn_tagpipe_pkg::*;
#(
    parameter int SLC_SETS = SLC_SETS_FULL,
    parameter int SF_SETS = SF_SETS_FULL,
    localparam int SLC_SET_W = $clog2(SLC_SETS),
    localparam int SF_SET_W = $clog2(SF_SETS),
    localparam int SF_BANK_AW = SF_SET_W - 2,
    localparam int SLC_TAG_BANK_AW = SLC_SET_W - 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    output logic o_init_done,
    input logic i_pres_valid,
    input pass_req_t i_pres,
    output logic o_pres_ready,
    input logic i_preq_valid,
    input pass_req_t i_preq,
    output logic o_preq_ready,
    output logic o_out_valid,
    output pass_out_t o_out,
    output logic [SF_SET_W-1:0] o_lock_sf_set,
    input way_mask_t i_lock_sf_mask,
    output logic [SLC_SET_W-1:0] o_lock_slc_set,
    input way_mask_t i_lock_slc_mask,
    input logic [3:0] i_resv,
    input logic i_vpass_valid,
    input vb_pass_t i_vpass,
    output logic o_vpass_ready,
    output logic o_vb_done_valid,
    output vb_id_t o_vb_done_idx,
    output logic o_vb_done_slc,
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input line_addr_t [VB_ENTRIES-1:0] i_vb_addr,
    input logic i_vb_avail,
    input logic [VB_TXN_IDS-1:0] i_vb_absorbed,
    input vb_id_t i_vb_alloc_idx,
    input owner_t i_vb_alloc_owner,
    output logic o_vb_alloc_valid,
    output vb_alloc_t o_vb_alloc,
    output logic o_sf_rd_valid,
    output logic [SF_SET_W-1:0] o_sf_rd_set,
    input sf_entry_t [WAYS-1:0] i_sf_row,
    input way_mask_t i_sf_single,
    input way_mask_t i_sf_double,
    input logic i_sf_degraded,
    output logic o_sf_wr_valid,
    output logic [SF_SET_W-1:0] o_sf_wr_set,
    output sf_entry_t [WAYS-1:0] o_sf_wr_row,
    output logic o_sf_init_valid,
    output logic [SF_BANK_AW-1:0] o_sf_init_idx,
    output logic o_sf_degrade_valid,
    output logic [SF_SET_W-1:0] o_sf_degrade_set,
    output logic o_sfp_re,
    output logic [SF_SET_W-1:0] o_sfp_raddr,
    input logic [PLRU_ROW_W-1:0] i_sfp_rdata,
    output logic o_sfp_we,
    output logic [SF_SET_W-1:0] o_sfp_waddr,
    output logic [PLRU_ROW_W-1:0] o_sfp_wdata,
    output logic o_slc_rd_valid,
    output slc_rd_t o_slc_rd,
    input slc_tag_entry_t [WAYS-1:0] i_slc_row,
    input way_mask_t i_slc_single,
    input way_mask_t i_slc_double,
    output logic o_slc_wr_valid,
    output slc_wr_t o_slc_wr,
    output logic o_slc_init_valid,
    output logic [SLC_TAG_BANK_AW-1:0] o_slc_init_idx,
    output logic o_slc_dcmd_valid,
    output slc_dcmd_t o_slc_dcmd,
    input logic i_slc_dcmd_ready,
    input logic i_slc_ddone_valid,
    input slc_ddone_t i_slc_ddone,
    input logic i_maint_valid,
    input slc_maint_t i_maint,
    output logic o_maint_ready,
    input logic i_contain_valid,
    input line_addr_t i_contain_addr,
    output logic o_contain_ready,
    input logic i_fence_clear,
    output logic o_fence_any,
    output logic o_fence_all,
    output logic o_slcp_re,
    output logic [SLC_SET_W-1:0] o_slcp_raddr,
    input logic [PLRU_ROW_W-1:0] i_slcp_rdata,
    output logic o_slcp_we,
    output logic [SLC_SET_W-1:0] o_slcp_waddr,
    output logic [PLRU_ROW_W-1:0] o_slcp_wdata,
    output logic o_snp_valid,
    output snp_cmd_t o_snp,
    input logic i_snp_ready,
    output logic o_mem_valid,
    output mem_cmd_t o_mem,
    input logic [5:0] i_memrd_free,
    input logic [4:0] i_memwr_free,
    input logic [DB_LINE_W:0] i_db_free_count,
    input db_line_t [1:0] i_db_take_line,
    output logic [1:0] o_db_take_valid,
    output owner_t [1:0] o_db_take_owner,
    output line_addr_t [1:0] o_db_take_addr,
    output logic o_db_take_operand,
    output logic o_db_fence_valid,
    output db_line_t o_db_fence_line,
    output logic o_monitor_valid,
    output monitor_req_t o_monitor,
    output logic o_alu_cmd_valid,
    output alu_cmd_t o_alu_cmd,
    input logic i_alu_cmd_ready,
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic [CE_SOURCES-1:0] o_ce,
    output logic o_idle
);

  // Snoop commands wait here when the snoop engine is busy
  localparam int SNPQ_DEPTH = 8;
  localparam int SNPQ_COUNT_W = $clog2(SNPQ_DEPTH + 1);

  // SLC data commands wait here when the SLC has no room
  localparam int DQ_DEPTH = 4;
  localparam int DQ_COUNT_W = $clog2(DQ_DEPTH + 1);

  localparam int INIT_SETS = (SF_SETS > SLC_SETS) ? SF_SETS : SLC_SETS;
  localparam int INIT_W = $clog2(INIT_SETS);
  localparam logic [INIT_W-1:0] INIT_LAST = INIT_W'(INIT_SETS - 1);

  // Initialization walk
  logic init_start_r;
  logic init_busy_r;
  logic [INIT_W-1:0] init_idx_r;

  // Stage registers
  logic s2_valid_r;
  logic s3_valid_r;
  logic s4_valid_r;
  logic s5_valid_r;
  logic s6_valid_r;
  stage_t s2_r;
  stage_t s3_r;
  stage_t s4_r;
  stage_t s5_r;
  logic s6_trk_r;
  logic s6_maint_r;
  logic s6_slc_bad_r;
  logic s6_contain_r;
  logic s5_slc_bad_r;
  logic s6_arrays_r;
  line_addr_t s6_addr_r;
  vb_id_t s6_vb_r;

  // Copies of the S2 sets for the tracker's way-lock compare, which reads them in
  // every entry. They are kept apart from s2_r so that its own readers do not share
  // that load.
  (* keep *) logic [SF_SET_W-1:0] lock_sf_set_r;
  (* keep *) logic [SLC_SET_W-1:0] lock_slc_set_r;

  // SLC ways written by victim passes, locked until their victim entry is freed
  logic [VB_ENTRIES-1:0] vb_lock_valid_r;
  logic [VB_ENTRIES-1:0][SLC_SET_W-1:0] vb_lock_set_r;
  way_t [VB_ENTRIES-1:0] vb_lock_way_r;
  way_mask_t s2_vb_lock;
  way_t vb_done_way;

  // S1 to S3
  stage_t s1;
  logic s1_go;
  logic victim_wr_claim;
  logic [SNPQ_COUNT_W-1:0] snpq_count;
  logic snpq_valid;
  logic s3_fenced;
  look_t s3_look;
  prep_t s3_prep;
  snoop_facts_t s3_snoop;

  // S4 to S6. The stash unit gets copies of the first-pass flag and the stash
  // classes of its own, which are read across the whole S4 decision.
  (* keep *) logic s4_stash_first_r;
  (* keep *) logic s4_stash_write_r;
  (* keep *) logic s4_stash_once_r;
  look_t s4_look_r;
  prep_t s4_prep_r;
  snoop_facts_t s4_snoop_r;
  copy_t s4_copy_r;
  act_t s4_act;
  upd_t s4_upd;
  logic [1:0] s5_take_count;
  logic s5_vb_alloc;
  logic [VB_ENTRIES-1:0] vb_open;
  logic vb_open_two;
  logic s5_mem_rd;
  logic s5_mem_wr;
  logic [1:0] s5_cmd_count;
  logic [DQ_COUNT_W-1:0] dq_count;
  logic [DQ_COUNT_W:0] dq_left;
  logic [1:0] cmd_room;
  logic alu_room;

  // Initialization walk

  // Start the walk in the first cycle out of reset, so no write is made while in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_start_r <= 1'b1;
      init_busy_r  <= 1'b0;
      init_idx_r   <= '0;
    end else begin
      init_start_r <= 1'b0;
      if (init_start_r) begin
        init_busy_r <= 1'b1;
      end else if (init_busy_r) begin
        init_idx_r <= init_idx_r + 1'b1;
        if (init_idx_r == INIT_LAST) begin
          init_busy_r <= 1'b0;
        end
      end
    end
  end

  assign o_init_done = !init_busy_r && !init_start_r;
  assign o_sf_init_valid = init_busy_r && (init_idx_r < INIT_W'(SF_SETS / TAG_BANKS));
  assign o_sf_init_idx = init_idx_r[SF_BANK_AW-1:0];
  assign o_slc_init_valid = init_busy_r && (init_idx_r < INIT_W'(SLC_SETS / TAG_BANKS));
  assign o_slc_init_idx = init_idx_r[SLC_TAG_BANK_AW-1:0];

  // S1 issue

  ehn_tagpipe_issue #(
      .SLC_SETS  (SLC_SETS),
      .SF_SETS   (SF_SETS),
      .SNPQ_DEPTH(SNPQ_DEPTH),
      .DQ_DEPTH  (DQ_DEPTH)
  ) u_issue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (o_init_done),
      .i_pres_valid     (i_pres_valid),
      .i_pres           (i_pres),
      .o_pres_ready     (o_pres_ready),
      .i_preq_valid     (i_preq_valid),
      .i_preq           (i_preq),
      .o_preq_ready     (o_preq_ready),
      .i_vpass_valid    (i_vpass_valid),
      .i_vpass          (i_vpass),
      .o_vpass_ready    (o_vpass_ready),
      .i_vb_addr        (i_vb_addr),
      .i_maint_valid    (i_maint_valid),
      .i_maint          (i_maint),
      .o_maint_ready    (o_maint_ready),
      .i_contain_valid  (i_contain_valid),
      .i_contain_addr   (i_contain_addr),
      .o_contain_ready  (o_contain_ready),
      .i_s2_valid       (s2_valid_r),
      .i_s2             (s2_r),
      .i_s3_valid       (s3_valid_r),
      .i_s3             (s3_r),
      .i_s4_valid       (s4_valid_r),
      .i_s4             (s4_r),
      .i_s5_valid       (s5_valid_r),
      .i_s5             (s5_r),
      .i_s6_valid       (s6_valid_r),
      .i_s6_arrays      (s6_arrays_r),
      .i_s6_addr        (s6_addr_r),
      .i_sf_wr_valid    (o_sf_wr_valid),
      .i_slc_wr_valid   (o_slc_wr_valid),
      .i_s5_mem_wr      (s5_mem_wr),
      .i_snpq_count     (snpq_count),
      .i_memwr_free     (i_memwr_free),
      .i_dq_count       (dq_count),
      .o_go             (s1_go),
      .o_s1             (s1),
      .o_victim_wr_claim(victim_wr_claim)
  );

  // Array reads
  assign o_sf_rd_valid = s1_go && s1.arrays;
  assign o_sf_rd_set = s1.pass.addr[SF_SET_W-1:0];
  assign o_slc_rd_valid = s1_go && s1.arrays;
  always_comb begin
    o_slc_rd = '0;
    o_slc_rd.set[SLC_SET_W-1:0] = s1.pass.addr[SLC_SET_W-1:0];
  end
  assign o_sfp_re = s1_go && s1.arrays;
  assign o_sfp_raddr = s1.pass.addr[SF_SET_W-1:0];
  assign o_slcp_re = s1_go && s1.arrays;
  assign o_slcp_raddr = s1.pass.addr[SLC_SET_W-1:0];

  // Stage valid and pass registers

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_go;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_r <= s1;
    lock_sf_set_r <= s1.pass.addr[SF_SET_W-1:0];
    lock_slc_set_r <= s1.pass.addr[SLC_SET_W-1:0];
    s3_r <= s2_r;
    s4_r <= s3_r;
    s5_r <= s4_r;
    s6_trk_r <= s5_r.trk;
    s6_maint_r <= s5_r.maint;
    s6_slc_bad_r <= s5_slc_bad_r;
    s6_contain_r <= s5_r.maint && (s5_r.m.kind == MAINT_CONTAIN);
    s6_arrays_r <= s5_r.arrays;
    s6_addr_r <= s5_r.pass.addr;
    s6_vb_r <= s5_r.vb;
  end

  // S2 read

  assign o_lock_sf_set  = lock_sf_set_r;
  assign o_lock_slc_set = lock_slc_set_r;

  // Add the ways that victim passes are still writing in the pass's SLC set
  always_comb begin
    s2_vb_lock = '0;
    for (int v = 0; v < VB_ENTRIES; v++) begin
      if (vb_lock_valid_r[v] && vb_lock_set_r[v] == s2_r.pass.addr[SLC_SET_W-1:0]) begin
        s2_vb_lock[vb_lock_way_r[v]] = 1'b1;
      end
    end
  end

  // S3 check

  ehn_tagpipe_check #(
      .SLC_SETS(SLC_SETS),
      .SF_SETS (SF_SETS)
  ) u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_sfp_rdata    (i_sfp_rdata),
      .i_slcp_rdata   (i_slcp_rdata),
      .i_lock_sf_mask (i_lock_sf_mask),
      .i_lock_slc_mask(i_lock_slc_mask | s2_vb_lock),
      .i_s3_valid     (s3_valid_r),
      .i_s3           (s3_r),
      .i_sf_row       (i_sf_row),
      .i_sf_single    (i_sf_single),
      .i_sf_double    (i_sf_double),
      .i_sf_degraded  (i_sf_degraded),
      .i_slc_row      (i_slc_row),
      .i_slc_single   (i_slc_single),
      .i_slc_double   (i_slc_double),
      .i_vb_valid     (i_vb_valid),
      .i_vb_addr      (i_vb_addr),
      .i_fenced       (s3_fenced),
      .o_look         (s3_look),
      .o_prep         (s3_prep),
      .o_snoop        (s3_snoop)
  );

  always_ff @(posedge i_clk) begin
    s4_look_r <= s3_look;
    s4_prep_r <= s3_prep;
    s4_snoop_r <= s3_snoop;
    s5_slc_bad_r <= s4_look_r.slc_bad;
  end

  // Copy the context and opcode for the stash unit and for the decision table, whose
  // opcode and exclusive flag are decoded here as the stash unit passes them on
  always_ff @(posedge i_clk) begin
    s4_copy_r.stash_ctx <= s3_r.pass.ctx;
    s4_copy_r.stash_opcode <= s3_r.pass.opcode;
    s4_copy_r.table_ctx <= s3_r.pass.ctx;
    s4_copy_r.table_opcode <= table_opcode(s3_r.pass.opcode);
    s4_copy_r.table_excl <= s3_r.pass.excl && !(s3_r.stash_write || s3_r.stash_once);
    s4_copy_r.table_op <= op_hot(table_opcode(s3_r.pass.opcode));
    s4_stash_first_r <= s3_prep.first;
    s4_stash_write_r <= s3_r.stash_write;
    s4_stash_once_r <= s3_r.stash_once;
  end

  // S4 decide

  // Let S4 send SLC commands only into room left after the pass in S5
  assign dq_left = (DQ_COUNT_W + 1)'(DQ_DEPTH) - (DQ_COUNT_W + 1)'(dq_count) -
      (DQ_COUNT_W + 1)'(s5_cmd_count);
  assign cmd_room = (dq_left >= 2) ? 2'd2 : 2'(dq_left);

  // Find the victim entries that can be taken: free, with a TxnID that no record holds.
  // An entry whose two TxnIDs are both held stays closed until the records are cleared.
  assign vb_open = ~i_vb_valid &
      ~(i_vb_absorbed[VB_ENTRIES-1:0] & i_vb_absorbed[VB_TXN_IDS-1:VB_ENTRIES]);
  assign vb_open_two = (vb_open & (vb_open - 1'b1)) != '0;

  ehn_tagpipe_s4 #(
      .SLC_SETS(SLC_SETS),
      .SF_SETS (SF_SETS)
  ) u_s4 (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alu_room       (alu_room),
      .i_valid          (s4_valid_r),
      .i_stage          (s4_r),
      .i_look           (s4_look_r),
      .i_prep           (s4_prep_r),
      .i_snoop          (s4_snoop_r),
      .i_copy           (s4_copy_r),
      .i_stash_first    (s4_stash_first_r),
      .i_stash_write    (s4_stash_write_r),
      .i_stash_once     (s4_stash_once_r),
      .i_resv           (i_resv),
      .i_victim_wr_claim(victim_wr_claim),
      .i_memrd_free     (i_memrd_free),
      .i_memwr_free     (i_memwr_free),
      .i_db_free_count  (i_db_free_count),
      .i_vb_avail       (i_vb_avail),
      .i_vb_open_two    (vb_open_two),
      .i_s5_take_count  (s5_take_count),
      .i_s5_vb_alloc    (s5_vb_alloc),
      .i_s5_mem_rd      (s5_mem_rd),
      .i_s5_mem_wr      (s5_mem_wr),
      .i_cmd_room       (cmd_room),
      .o_act            (s4_act),
      .o_upd            (s4_upd)
  );

  // S5 dispatch and S6 write

  ehn_tagpipe_dispatch #(
      .SLC_SETS  (SLC_SETS),
      .SF_SETS   (SF_SETS),
      .SNPQ_DEPTH(SNPQ_DEPTH),
      .DQ_DEPTH  (DQ_DEPTH)
  ) u_dispatch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_s4_valid        (s4_valid_r),
      .i_act             (s4_act),
      .i_upd             (s4_upd),
      .i_s5_valid        (s5_valid_r),
      .i_s5              (s5_r),
      .i_s6_valid        (s6_valid_r),
      .i_s6_trk          (s6_trk_r),
      .i_s6_maint        (s6_maint_r),
      .i_s6_addr         (s6_addr_r),
      .i_s6_vb           (s6_vb_r),
      .i_init_busy       (init_busy_r),
      .i_init_sf_set     (init_idx_r[SF_SET_W-1:0]),
      .i_init_slc_valid  (init_busy_r && (init_idx_r < INIT_W'(SLC_SETS))),
      .i_init_slc_set    (init_idx_r[SLC_SET_W-1:0]),
      .o_s5_take_count   (s5_take_count),
      .o_s5_vb_alloc     (s5_vb_alloc),
      .o_s5_mem_rd       (s5_mem_rd),
      .o_s5_mem_wr       (s5_mem_wr),
      .o_snpq_count      (snpq_count),
      .o_snpq_valid      (snpq_valid),
      .o_s5_cmd_count    (s5_cmd_count),
      .o_dq_count        (dq_count),
      .o_out_valid       (o_out_valid),
      .o_out             (o_out),
      .o_vb_done_valid   (o_vb_done_valid),
      .o_vb_done_idx     (o_vb_done_idx),
      .o_vb_done_slc     (o_vb_done_slc),
      .o_vb_done_way     (vb_done_way),
      .o_snp_valid       (o_snp_valid),
      .o_snp             (o_snp),
      .i_snp_ready       (i_snp_ready),
      .o_mem_valid       (o_mem_valid),
      .o_mem             (o_mem),
      .i_db_take_line    (i_db_take_line),
      .o_db_take_valid   (o_db_take_valid),
      .o_db_take_owner   (o_db_take_owner),
      .o_db_take_addr    (o_db_take_addr),
      .o_db_take_operand (o_db_take_operand),
      .o_db_fence_valid  (o_db_fence_valid),
      .o_db_fence_line   (o_db_fence_line),
      .i_vb_valid        (i_vb_valid),
      .i_vb_alloc_owner  (i_vb_alloc_owner),
      .o_vb_alloc_valid  (o_vb_alloc_valid),
      .o_vb_alloc        (o_vb_alloc),
      .o_slc_dcmd_valid  (o_slc_dcmd_valid),
      .o_slc_dcmd        (o_slc_dcmd),
      .i_slc_dcmd_ready  (i_slc_dcmd_ready),
      .o_monitor_valid   (o_monitor_valid),
      .o_monitor         (o_monitor),
      .o_alu_cmd_valid   (o_alu_cmd_valid),
      .o_alu_cmd         (o_alu_cmd),
      .i_alu_cmd_ready   (i_alu_cmd_ready),
      .o_alu_room        (alu_room),
      .o_sf_wr_valid     (o_sf_wr_valid),
      .o_sf_wr_set       (o_sf_wr_set),
      .o_sf_wr_row       (o_sf_wr_row),
      .o_sf_degrade_valid(o_sf_degrade_valid),
      .o_sf_degrade_set  (o_sf_degrade_set),
      .o_slc_wr_valid    (o_slc_wr_valid),
      .o_slc_wr          (o_slc_wr),
      .o_sfp_we          (o_sfp_we),
      .o_sfp_waddr       (o_sfp_waddr),
      .o_sfp_wdata       (o_sfp_wdata),
      .o_slcp_we         (o_slcp_we),
      .o_slcp_waddr      (o_slcp_waddr),
      .o_slcp_wdata      (o_slcp_wdata),
      .o_err_valid       (o_err_valid),
      .o_err             (o_err),
      .o_ce              (o_ce)
  );

  assign o_idle = o_init_done && !s2_valid_r && !s3_valid_r && !s4_valid_r && !s5_valid_r &&
                  !s6_valid_r && !snpq_valid && (dq_count == '0) && alu_room;

  // Victim-pass SLC locks

  // Lock the way from the victim pass's S6 until the victim entry leaves, which it does
  // once the SLC has written the line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vb_lock_valid_r <= '0;
    end else begin
      for (int v = 0; v < VB_ENTRIES; v++) begin
        if (o_vb_done_valid && o_vb_done_slc && o_vb_done_idx == vb_id_t'(v)) begin
          vb_lock_valid_r[v] <= 1'b1;
        end else if (!i_vb_valid[v]) begin
          vb_lock_valid_r[v] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_vb_done_valid && o_vb_done_slc) begin
      vb_lock_set_r[o_vb_done_idx] <= s6_addr_r[SLC_SET_W-1:0];
      vb_lock_way_r[o_vb_done_idx] <= vb_done_way;
    end
  end

  // Fence table. A containment pass fences its own set, as a tag error found by the
  // same pass would.

  ehn_tagpipe_fence #(
      .SLC_SETS(SLC_SETS)
  ) u_fence (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_fence_clear),
      .i_add_valid(s6_valid_r && (s6_slc_bad_r || s6_contain_r)),
      .i_add_set  (s6_addr_r[SLC_SET_W-1:0]),
      .i_look_set (s3_r.pass.addr[SLC_SET_W-1:0]),
      .o_fenced   (s3_fenced),
      .o_any      (o_fence_any),
      .o_all      (o_fence_all)
  );

  logic unused_inputs;
  assign unused_inputs = ^{i_slc_ddone_valid, i_slc_ddone, i_vb_alloc_idx, i_cfg};

  // Assertions

`ifndef SYNTHESIS
  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done)
  else $error("init done fell without reset");

  a_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_sf_rd_valid && o_sf_wr_valid |-> o_sf_rd_set[1:0] != o_sf_wr_set[1:0])
  else $error("SF read and write to one bank in one cycle");

  a_db_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_db_take_valid[0] |-> i_db_free_count >= (DB_LINE_W + 1)'(s5_take_count))
  else $error("data-buffer line taken from an empty pool");

  a_vb_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vb_alloc_valid |-> i_vb_avail)
  else $error("victim moved into a full victim buffer");

  a_vb_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (vb_open != '0) == i_vb_avail)
  else $error("open victim entries differ from the victim buffer's own");

  a_mem_rd_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_valid && !o_mem.write |-> i_memrd_free != '0)
  else $error("memory read without a free slot");

  a_mem_wr_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_valid && o_mem.write |-> i_memwr_free != '0)
  else $error("memory write without a free slot");

  a_vpass_no_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s4_valid_r && !s4_r.trk && !s4_r.maint |-> s4_look_r.vb_match == '0)
  else $error("victim pass matched another victim entry");

  a_slc_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_slc_rd_valid && o_slc_wr_valid |-> o_slc_rd.set[1:0] != o_slc_wr.set[1:0])
  else $error("SLC tag read and write to one bank in one cycle");

  a_lock_sets_copy_s2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s2_valid_r |-> lock_sf_set_r == s2_r.pass.addr[SF_SET_W-1:0] &&
                   lock_slc_set_r == s2_r.pass.addr[SLC_SET_W-1:0])
  else $error("way-lock set copy differs from the S2 pass");

  a_stash_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s4_valid_r |-> s4_stash_first_r == s4_prep_r.first &&
                   s4_stash_write_r == s4_r.stash_write && s4_stash_once_r == s4_r.stash_once)
  else $error("stash unit's copies differ from the S4 pass");

  a_table_op_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s4_valid_r |-> $onehot0(s4_copy_r.table_op))
  else $error("decision-table opcode copy is not one-hot");
`endif

endmodule
