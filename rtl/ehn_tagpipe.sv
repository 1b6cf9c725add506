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

  // Fenced SLC sets
  localparam int FENCES = 8;
  localparam int FENCE_IDX_W = $clog2(FENCES);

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
  logic s5_slc_bad_r;

  // Fences
  logic [FENCES-1:0] fence_valid_r;
  logic [FENCES-1:0][SLC_SET_W-1:0] fence_set_r;
  logic fence_all_r;
  logic [FENCES-1:0] fence_hit;
  logic [FENCES-1:0] fence_free;
  logic [FENCE_IDX_W-1:0] fence_slot;
  logic fence_add;
  logic s6_arrays_r;
  line_addr_t s6_addr_r;
  vb_id_t s6_vb_r;

  // SLC ways written by victim passes, locked until their victim entry is freed
  logic [VB_ENTRIES-1:0] vb_lock_valid_r;
  logic [VB_ENTRIES-1:0][SLC_SET_W-1:0] vb_lock_set_r;
  way_t [VB_ENTRIES-1:0] vb_lock_way_r;
  way_mask_t s2_vb_lock;
  way_t vb_done_way;

  // S1
  localparam int STAGES = 5;
  logic [STAGES-1:0] stage_live;
  logic [STAGES-1:0][SF_SET_W-1:0] stage_sf_set;
  logic [STAGES-1:0][SLC_SET_W-1:0] stage_slc_set;
  stage_t s1;
  logic s1_go;
  logic pres_held;
  logic preq_held;
  logic vpass_held;
  logic maint_held;
  line_addr_t maint_addr;
  logic pres_go;
  logic vpass_go;
  logic maint_go;
  logic preq_go;
  logic snpq_block;
  logic vpass_mem_ok;
  logic victim_wr_claim;
  logic [2:0] trk_in_flight;
  logic [2:0] wr_ahead;
  logic [SNPQ_COUNT_W-1:0] snpq_count;
  logic snpq_valid;

  // S2
  logic [PLRU_W-1:0] s2_sfp_tree;
  logic s2_sfp_single;
  logic s2_sfp_double;
  logic [PLRU_W-1:0] s2_slcp_tree;
  logic s2_slcp_single;
  logic s2_slcp_double;
  logic [PLRU_CHK_W-1:0] unused_sfp_syndrome;
  logic [PLRU_CHK_W-1:0] unused_slcp_syndrome;

  // S3
  way_mask_t s3_lock_sf_r;
  way_mask_t s3_lock_slc_r;
  logic [PLRU_W-1:0] s3_sfp_tree_r;
  logic s3_sfp_single_r;
  logic s3_sfp_double_r;
  logic [PLRU_W-1:0] s3_slcp_tree_r;
  logic s3_slcp_single_r;
  logic s3_slcp_double_r;
  logic [PLRU_W-1:0] s3_sfp_base;
  way_mask_t s3_sf_hit;
  way_mask_t s3_sf_live;
  way_mask_t s3_sf_valid;
  way_mask_t s3_sf_held;
  way_mask_t s3_sf_others;
  way_mask_t s3_sf_owner_other;
  way_mask_t s3_slc_hit;
  logic [VB_ENTRIES-1:0] s3_vb_match;
  sf_entry_t [WAYS-1:0] s3_sf_row;
  sf_entry_t s3_entry;
  logic s3_free_valid;
  logic s3_victim_valid;
  way_t s3_victim_way;
  logic [PLRU_W-1:0] unused_s3_tree;
  rnf_vec_t s3_req_bit;
  rnf_vec_t s3_owner_vec;
  slc_tag_entry_t [WAYS-1:0] s3_slc_row;
  logic s3_slc_bad;
  way_mask_t s3_slc_keep;
  logic s3_fenced;
  way_mask_t s3_slc_valid;
  way_mask_t s3_allow;
  way_mask_t s3_slc_free;
  logic [1:0] s3_group;
  slc_tag_entry_t s3_slc_entry;
  logic s3_slc_victim_valid;
  way_t s3_slc_victim_way;
  way_t s3_alloc_way;
  logic [PLRU_W-1:0] s3_slcp_base;
  logic [PLRU_W-1:0] unused_s3_slc_tree;
  look_t s3_look;

  // S4 to S6
  look_t s4_look_r;
  act_t s4_act;
  upd_t s4_upd;
  logic [1:0] s5_take_count;
  logic s5_vb_alloc;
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

  // Sets of the passes in S2 to S6 that read the arrays
  always_comb begin
    stage_live = {
      s6_valid_r && s6_arrays_r,
      s5_valid_r && s5_r.arrays,
      s4_valid_r && s4_r.arrays,
      s3_valid_r && s3_r.arrays,
      s2_valid_r && s2_r.arrays
    };
    stage_sf_set = {
      s6_addr_r[SF_SET_W-1:0],
      s5_r.pass.addr[SF_SET_W-1:0],
      s4_r.pass.addr[SF_SET_W-1:0],
      s3_r.pass.addr[SF_SET_W-1:0],
      s2_r.pass.addr[SF_SET_W-1:0]
    };
    stage_slc_set = {
      s6_addr_r[SLC_SET_W-1:0],
      s5_r.pass.addr[SLC_SET_W-1:0],
      s4_r.pass.addr[SLC_SET_W-1:0],
      s3_r.pass.addr[SLC_SET_W-1:0],
      s2_r.pass.addr[SLC_SET_W-1:0]
    };
  end

  // Hold a pass whose set is still on its way through S2 to S6, or whose bank S6 writes
  function automatic logic held(input logic [SF_SET_W-1:0] sf_set,
                                input logic [SLC_SET_W-1:0] slc_set, input logic [STAGES-1:0] live,
                                input logic [STAGES-1:0][SF_SET_W-1:0] sf_sets,
                                input logic [STAGES-1:0][SLC_SET_W-1:0] slc_sets, input logic sf_wr,
                                input logic slc_wr, input logic [1:0] wr_bank);
    logic hold;
    hold = 1'b0;
    for (int st = 0; st < STAGES; st++) begin
      if (live[st] && (sf_sets[st] == sf_set || slc_sets[st] == slc_set)) hold = 1'b1;
    end
    if (sf_wr && wr_bank == sf_set[1:0]) hold = 1'b1;
    if (slc_wr && wr_bank == slc_set[1:0]) hold = 1'b1;
    return hold;
  endfunction

  assign pres_held = held(
      i_pres.addr[SF_SET_W-1:0],
      i_pres.addr[SLC_SET_W-1:0],
      stage_live,
      stage_sf_set,
      stage_slc_set,
      o_sf_wr_valid,
      o_slc_wr_valid,
      s6_addr_r[1:0]
  );
  assign preq_held = held(
      i_preq.addr[SF_SET_W-1:0],
      i_preq.addr[SLC_SET_W-1:0],
      stage_live,
      stage_sf_set,
      stage_slc_set,
      o_sf_wr_valid,
      o_slc_wr_valid,
      s6_addr_r[1:0]
  );

  assign vpass_held = held(
      i_vpass.addr[SF_SET_W-1:0],
      i_vpass.addr[SLC_SET_W-1:0],
      stage_live,
      stage_sf_set,
      stage_slc_set,
      o_sf_wr_valid,
      o_slc_wr_valid,
      s6_addr_r[1:0]
  );

  // A scrub step names a set and a way but no line
  assign maint_addr = (i_maint.kind inside {MAINT_POISON, MAINT_POISON_SET}) ?
      i_maint.addr : line_addr_t'(i_maint.set[SLC_SET_W-1:0]);
  assign maint_held = held(
      maint_addr[SF_SET_W-1:0],
      maint_addr[SLC_SET_W-1:0],
      stage_live,
      stage_sf_set,
      stage_slc_set,
      o_sf_wr_valid,
      o_slc_wr_valid,
      s6_addr_r[1:0]
  );

  // Keep room in the snoop queue for every tracker pass already past S1, so S5 never stalls
  assign trk_in_flight = 3'(s2_valid_r && s2_r.trk) + 3'(s3_valid_r && s3_r.trk) +
                         3'(s4_valid_r && s4_r.trk) + 3'(s5_valid_r && s5_r.trk);
  assign snpq_block = ({1'b0, snpq_count} + 5'(trk_in_flight)) >= 5'(SNPQ_DEPTH);

  // Admit a victim pass only when a write slot is left after every write that a pass
  // ahead of it may still make, because a victim pass cannot replay. Requests and
  // replays take no write slot while a victim pass waits or is on its way to S5, so
  // only the result and victim passes ahead count.
  assign wr_ahead = 3'(s2_valid_r && s2_r.may_write) + 3'(s3_valid_r && s3_r.may_write) +
                    3'(s4_valid_r && s4_r.may_write) + 3'(s5_mem_wr);
  assign vpass_mem_ok = (5'(wr_ahead) < i_memwr_free);
  assign victim_wr_claim = i_vpass_valid || (s2_valid_r && !s2_r.trk) || (s3_valid_r && !s3_r.trk);

  // Arbitrate: result, then victim, then maintenance, then replay or request
  assign pres_go = o_init_done && i_pres_valid && !pres_held && !snpq_block;
  assign vpass_go = o_init_done && i_vpass_valid && !vpass_held && vpass_mem_ok && !pres_go;
  assign maint_go = o_init_done && i_maint_valid && !maint_held && !pres_go && !vpass_go;
  assign preq_go = o_init_done && i_preq_valid && !preq_held && !snpq_block && !pres_go &&
                   !vpass_go && !maint_go;
  assign s1_go = pres_go || vpass_go || maint_go || preq_go;

  assign o_pres_ready = pres_go;
  assign o_vpass_ready = vpass_go;
  assign o_maint_ready = maint_go;
  assign o_preq_ready = preq_go;

  always_comb begin
    s1 = '0;
    if (pres_go) begin
      s1.trk = 1'b1;
      s1.arrays = 1'b1;
      s1.pass = i_pres;
      s1.may_write = 1'b1;
    end else if (vpass_go) begin
      s1.arrays = 1'b1;
      s1.may_write = 1'b1;
      s1.pass.kind = PASS_VICTIM;
      s1.pass.addr = i_vpass.addr;
      s1.pass.has_line = 1'b1;
      s1.pass.line = i_vpass.line;
      s1.pass.rn = rn_idx_t'(i_vpass.owner);
      s1.vb = i_vpass.vb;
    end else if (maint_go) begin
      s1.arrays = 1'b1;
      s1.maint = 1'b1;
      s1.m = i_maint;
      s1.pass.kind = PASS_MAINT;
      s1.pass.addr = maint_addr;
    end else begin
      s1.trk = 1'b1;
      s1.arrays = 1'b1;
      s1.pass = i_preq;
    end
  end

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
    s3_r <= s2_r;
    s4_r <= s3_r;
    s5_r <= s4_r;
    s6_trk_r <= s5_r.trk;
    s6_maint_r <= s5_r.maint;
    s6_slc_bad_r <= s5_slc_bad_r;
    s6_arrays_r <= s5_r.arrays;
    s6_addr_r <= s5_r.pass.addr;
    s6_vb_r <= s5_r.vb;
  end

  // S2 read

  assign o_lock_sf_set  = s2_r.pass.addr[SF_SET_W-1:0];
  assign o_lock_slc_set = s2_r.pass.addr[SLC_SET_W-1:0];

  // Correct both pLRU entries as they arrive
  ehn_secded_dec #(
      .DATA_W(PLRU_W)
  ) u_sfp_dec (
      .i_data    (i_sfp_rdata[PLRU_W-1:0]),
      .i_check   (i_sfp_rdata[PLRU_ROW_W-1:PLRU_W]),
      .o_data    (s2_sfp_tree),
      .o_single  (s2_sfp_single),
      .o_double  (s2_sfp_double),
      .o_syndrome(unused_sfp_syndrome)
  );

  ehn_secded_dec #(
      .DATA_W(PLRU_W)
  ) u_slcp_dec (
      .i_data    (i_slcp_rdata[PLRU_W-1:0]),
      .i_check   (i_slcp_rdata[PLRU_ROW_W-1:PLRU_W]),
      .o_data    (s2_slcp_tree),
      .o_single  (s2_slcp_single),
      .o_double  (s2_slcp_double),
      .o_syndrome(unused_slcp_syndrome)
  );

  // Add the ways that victim passes are still writing in the pass's SLC set
  always_comb begin
    s2_vb_lock = '0;
    for (int v = 0; v < VB_ENTRIES; v++) begin
      if (vb_lock_valid_r[v] && vb_lock_set_r[v] == s2_r.pass.addr[SLC_SET_W-1:0]) begin
        s2_vb_lock[vb_lock_way_r[v]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s3_lock_sf_r <= i_lock_sf_mask;
    s3_lock_slc_r <= i_lock_slc_mask | s2_vb_lock;
    s3_sfp_tree_r <= s2_sfp_tree;
    s3_sfp_single_r <= s2_sfp_single;
    s3_sfp_double_r <= s2_sfp_double;
    s3_slcp_tree_r <= s2_slcp_tree;
    s3_slcp_single_r <= s2_slcp_single;
    s3_slcp_double_r <= s2_slcp_double;
  end

  // S3 check

  // Keep the good ways of the SLC row. After a double-bit error in a tag only the dirty
  // lines with good tags stay, because memory still holds the clean ones.
  assign s3_slc_bad = (i_slc_double != '0);
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      s3_slc_keep[w] = i_slc_row[w].valid && !i_slc_double[w] &&
          (!s3_slc_bad || i_slc_row[w].dirty);
    end
  end

  // Compare tags; a way with a double-bit error counts as invalid
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      s3_sf_row[w] = i_sf_double[w] ? '0 : i_sf_row[w];
      s3_sf_live[w] = (i_sf_row[w].state != SF_INVALID) && !i_sf_double[w];
      s3_sf_valid[w] = (i_sf_row[w].state != SF_INVALID);
      s3_sf_held[w] = (i_sf_row[w].presence != '0);
      s3_sf_others[w] = (i_sf_row[w].presence & ~s3_req_bit) != '0;
      s3_sf_owner_other[w] = (i_sf_row[w].state == SF_UNIQUE || i_sf_row[w].state == SF_OWNED) &&
          !s3_req_bit[i_sf_row[w].owner];
      s3_sf_hit[w] = s3_sf_live[w] &&
                     (i_sf_row[w].tag == SF_TAG_W'(s3_r.pass.addr[LINE_ADDR_W-1:SF_SET_W]));
      s3_slc_hit[w] = s3_slc_keep[w] &&
                      (i_slc_row[w].tag == SLC_TAG_W'(s3_r.pass.addr[LINE_ADDR_W-1:SLC_SET_W]));
    end
  end

  // Select the hit entry here, where the stage has room for the mux, and decode its
  // owner beside the compare
  always_comb begin
    s3_entry = '0;
    s3_owner_vec = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (s3_sf_hit[w]) s3_entry = s3_entry | i_sf_row[w];
      if (s3_sf_hit[w] && (i_sf_row[w].state == SF_UNIQUE || i_sf_row[w].state == SF_OWNED)) begin
        s3_owner_vec = s3_owner_vec | (rnf_vec_t'(1) << i_sf_row[w].owner);
      end
    end
  end

  // Compare the line with the victim buffer, skipping a victim pass's own entry
  always_comb begin
    for (int v = 0; v < VB_ENTRIES; v++) begin
      s3_vb_match[v] = i_vb_valid[v] && (i_vb_addr[v] == s3_r.pass.addr) &&
                       !(!s3_r.trk && s3_r.vb == vb_id_t'(v));
    end
  end

  // Pick the ways a miss could take, so that S4 only has to choose. A pLRU entry
  // lost to a double-bit error starts again from the zero tree. The victim is
  // picked without the SF error flags, which are late, because a way with a
  // double-bit error is free and the victim is then not used.
  assign s3_sfp_base   = s3_sfp_double_r ? '0 : s3_sfp_tree_r;
  assign s3_free_valid = (s3_sf_live != '1);

  ehn_tagpipe_plru u_sf_victim (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (s3_valid_r && s3_r.trk),
      .i_tree        (s3_sfp_base),
      .i_cand        (s3_sf_valid & ~s3_lock_sf_r),
      .o_victim_valid(s3_victim_valid),
      .o_victim      (s3_victim_way),
      .i_touch_valid (1'b0),
      .i_touch_way   ('0),
      .o_tree        (unused_s3_tree)
  );

  // Select the hit entry and the row that a write would keep
  always_comb begin
    s3_slc_entry = '0;
    for (int w = 0; w < WAYS; w++) begin
      s3_slc_row[w]   = s3_slc_keep[w] ? i_slc_row[w] : '0;
      s3_slc_valid[w] = s3_slc_row[w].valid;
      if (s3_slc_hit[w]) s3_slc_entry = s3_slc_entry | i_slc_row[w];
    end
  end

  // Pick the way an allocation would take: the lowest allowed invalid way, else the
  // pLRU choice among the allowed ways with no live transaction
  assign s3_group = (32'(s3_r.pass.rn) < NUM_RN) ? i_cfg.group_of[s3_r.pass.rn] : 2'd0;
  assign s3_allow = i_cfg.way_mask[s3_group];
  assign s3_slc_free = s3_allow & ~s3_slc_valid;
  assign s3_slcp_base = s3_slcp_double_r ? '0 : s3_slcp_tree_r;

  ehn_tagpipe_plru u_slc_victim (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (s3_valid_r && s3_r.trk),
      .i_tree        (s3_slcp_base),
      .i_cand        (s3_allow & s3_slc_valid & ~s3_lock_slc_r),
      .o_victim_valid(s3_slc_victim_valid),
      .o_victim      (s3_slc_victim_way),
      .i_touch_valid (1'b0),
      .i_touch_way   ('0),
      .o_tree        (unused_s3_slc_tree)
  );

  assign s3_alloc_way = (s3_slc_free != '0) ? first_way(s3_slc_free) : s3_slc_victim_way;

  assign s3_req_bit   = s3_r.pass.is_rnf ? (rnf_vec_t'(1) << s3_r.pass.rn[RNF_IDX_W-1:0]) : '0;

  always_comb begin
    s3_look = '0;
    s3_look.row = s3_sf_row;
    s3_look.hit_any = |s3_sf_hit;
    s3_look.hit_way = first_way(s3_sf_hit);
    s3_look.entry = s3_entry;
    s3_look.live = s3_sf_live;
    s3_look.lock = s3_lock_sf_r;
    s3_look.held = s3_sf_held;
    s3_look.free_valid = s3_free_valid;
    s3_look.free_way = first_way(~s3_sf_live);
    s3_look.victim_valid = s3_victim_valid;
    s3_look.victim_way = s3_victim_way;
    s3_look.sf_single = |i_sf_single;
    s3_look.sf_double = |i_sf_double;
    s3_look.degraded = i_sf_degraded;
    s3_look.slc_hit = s3_slc_hit;
    s3_look.slc_row = s3_slc_row;
    s3_look.slc_fix = (i_slc_single != '0) || (i_slc_double != '0);
    s3_look.slc_lock = s3_lock_slc_r;
    s3_look.slc_bad = s3_slc_bad;
    // The pass that finds the error treats its set as fenced already
    s3_look.fenced = s3_fenced || s3_slc_bad;
    s3_look.slc_hit_any = |s3_slc_hit;
    s3_look.slc_hit_way = first_way(s3_slc_hit);
    s3_look.slc_hit_entry = s3_slc_entry;
    s3_look.policy = i_cfg.policy[s3_group];
    s3_look.allow_any = (s3_allow != '0);
    s3_look.alloc_valid = (s3_slc_free != '0) || s3_slc_victim_valid;
    s3_look.alloc_way = s3_alloc_way;
    s3_look.alloc_dirty = (s3_slc_free == '0) && s3_slc_row[s3_slc_victim_way].dirty;
    s3_look.alloc_addr = line_addr_t'({
      s3_slc_row[s3_slc_victim_way].tag, s3_r.pass.addr[SLC_SET_W-1:0]
    });
    s3_look.sfp_tree = s3_sfp_base;
    s3_look.sfp_single = s3_sfp_single_r;
    s3_look.sfp_double = s3_sfp_double_r;
    s3_look.slcp_tree = s3_slcp_base;
    s3_look.slcp_single = s3_slcp_single_r;
    s3_look.slcp_double = s3_slcp_double_r;
    s3_look.vb_match = s3_vb_match;
    s3_look.req_bit = s3_req_bit;

    // Give S4 the facts about the other holders, worked out for every way beside the compare
    s3_look.others_any = (s3_sf_hit & s3_sf_others) != '0;
    s3_look.owner_other = (s3_sf_hit & s3_sf_owner_other) != '0;
    s3_look.owner_vec = s3_owner_vec;
    s3_look.sd_vec = rnf_vec_t'(1) << s3_r.pass.snp.sd_owner;
  end

  always_ff @(posedge i_clk) begin
    s4_look_r <= s3_look;
    s5_slc_bad_r <= s4_look_r.slc_bad;
  end

  // S4 decide

  // Let S4 send SLC commands only into room left after the pass in S5
  assign dq_left = (DQ_COUNT_W + 1)'(DQ_DEPTH) - (DQ_COUNT_W + 1)'(dq_count) -
      (DQ_COUNT_W + 1)'(s5_cmd_count);
  assign cmd_room = (dq_left >= 2) ? 2'd2 : 2'(dq_left);

  ehn_tagpipe_s4 #(
      .SLC_SETS(SLC_SETS),
      .SF_SETS (SF_SETS)
  ) u_s4 (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bcast_all      (i_cfg.bcast_all),
      .i_dct_en         (i_cfg.dct_en),
      .i_dmt_en         (i_cfg.dmt_en),
      .i_dwt_en         (i_cfg.dwt_en),
      .i_rnf_base       (i_cfg.rnf_base),
      .i_stash_en       (i_cfg.stash_en),
      .i_alu_room       (alu_room),
      .i_valid          (s4_valid_r),
      .i_stage          (s4_r),
      .i_look           (s4_look_r),
      .i_resv           (i_resv),
      .i_victim_wr_claim(victim_wr_claim),
      .i_memrd_free     (i_memrd_free),
      .i_memwr_free     (i_memwr_free),
      .i_db_free_count  (i_db_free_count),
      .i_vb_valid       (i_vb_valid),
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

  // Fence table

  // Fence the set of a pass that found a double-bit error in a tag, once. When the
  // table is full the whole SLC is fenced.
  always_comb begin
    fence_hit  = '0;
    fence_free = '0;
    for (int f = 0; f < FENCES; f++) begin
      fence_hit[f]  = fence_valid_r[f] && (fence_set_r[f] == s6_addr_r[SLC_SET_W-1:0]);
      fence_free[f] = !fence_valid_r[f];
    end
    fence_slot = '0;
    for (int f = FENCES - 1; f >= 0; f--) begin
      if (fence_free[f]) fence_slot = FENCE_IDX_W'(f);
    end
  end

  assign fence_add = s6_valid_r && s6_slc_bad_r && (fence_hit == '0) && !fence_all_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_valid_r <= '0;
      fence_all_r   <= 1'b0;
    end else if (i_fence_clear) begin
      fence_valid_r <= '0;
      fence_all_r   <= 1'b0;
    end else if (fence_add) begin
      if (fence_free == '0) begin
        fence_all_r <= 1'b1;
      end else begin
        fence_valid_r[fence_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fence_add && (fence_free != '0)) begin
      fence_set_r[fence_slot] <= s6_addr_r[SLC_SET_W-1:0];
    end
  end

  // Look the pass's set up in S3
  always_comb begin
    s3_fenced = fence_all_r;
    for (int f = 0; f < FENCES; f++) begin
      if (fence_valid_r[f] && fence_set_r[f] == s3_r.pass.addr[SLC_SET_W-1:0]) s3_fenced = 1'b1;
    end
  end

  assign o_fence_any = (fence_valid_r != '0) || fence_all_r;
  assign o_fence_all = fence_all_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_slc_ddone_valid, i_slc_ddone, i_vb_avail, i_vb_alloc_idx, i_cfg};

  // Assertions

`ifndef SYNTHESIS
  a_pres_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pres_valid && !o_pres_ready |=> i_pres_valid && $stable(
      i_pres
  ))
  else $error("result pass dropped or changed before it was taken");

  a_preq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_preq_valid && !o_preq_ready |=> i_preq_valid && $stable(
      i_preq
  ))
  else $error("request pass dropped or changed before it was taken");

  a_vpass_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_vpass_valid && !o_vpass_ready |=> i_vpass_valid && $stable(
      i_vpass
  ))
  else $error("victim pass dropped or changed before it was taken");

  a_no_pass_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_init_done |-> !s1_go)
  else $error("pass taken during the initialization walk");

  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done)
  else $error("init done fell without reset");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_pres_ready, o_preq_ready, o_vpass_ready, o_maint_ready}
  ))
  else $error("more than one pass taken in a cycle");

  a_sf_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> $onehot0(s3_sf_hit))
  else $error("line found in more than one SF way");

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

  a_mem_rd_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_valid && !o_mem.write |-> i_memrd_free != '0)
  else $error("memory read without a free slot");

  a_mem_wr_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_valid && o_mem.write |-> i_memwr_free != '0)
  else $error("memory write without a free slot");

  a_victim_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_vpass_ready |-> i_memwr_free > 5'(s5_mem_wr))
  else $error("victim pass taken with no write slot left for it");

  a_vpass_no_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s4_valid_r && !s4_r.trk && !s4_r.maint |-> s4_look_r.vb_match == '0)
  else $error("victim pass matched another victim entry");

  a_maint_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_maint_valid && !o_maint_ready |=> i_maint_valid && $stable(
      i_maint
  ))
  else $error("maintenance request dropped or changed before it was taken");

  a_slc_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_slc_rd_valid && o_slc_wr_valid |-> o_slc_rd.set[1:0] != o_slc_wr.set[1:0])
  else $error("SLC tag read and write to one bank in one cycle");
`endif

endmodule
