// Six-stage tag pipe

module ehn_tagpipe
  import ehn_pkg::*;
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
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input line_addr_t [VB_ENTRIES-1:0] i_vb_addr,
    input logic i_vb_avail,
    input vb_id_t i_vb_alloc_idx,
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
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic [CE_SOURCES-1:0] o_ce,
    output logic o_idle
);

  // The SLC is looked up but treated as missing in every decision
  localparam bit SLC_BYPASS = 1'b1;

  // Snoop commands wait here when the snoop engine is busy
  localparam int SNPQ_DEPTH = 8;
  localparam int SNPQ_COUNT_W = $clog2(SNPQ_DEPTH + 1);

  localparam int INIT_SETS = (SF_SETS > SLC_SETS) ? SF_SETS : SLC_SETS;
  localparam int INIT_W = $clog2(INIT_SETS);
  localparam logic [INIT_W-1:0] INIT_LAST = INIT_W'(INIT_SETS - 1);
  localparam int SNP_W = $bits(snp_cmd_t);
  localparam logic [3:0] INFO_SF_PLRU = 4'h1;
  localparam logic [3:0] INFO_SLC_PLRU = 4'h2;

  // One pass as it moves down the pipe. Victim passes fill kind, addr and line.
  typedef struct packed {
    logic trk;
    logic arrays;
    pass_req_t pass;
    vb_id_t vb;
  } stage_t;

  // Decision taken in S4, acted on in S5 and S6
  typedef struct packed {
    logic go;
    logic snp_valid;
    snp_cmd_t snp;
    logic mem_rd;
    logic mem_wr;
    logic mem_full;
    logic take_entry;
    logic take_victim;
    vb_alloc_t victim;
    pass_out_t out;
  } act_t;

  // Array updates written in S6
  typedef struct packed {
    logic sf_wr;
    sf_entry_t [WAYS-1:0] sf_row;
    logic degrade;
    logic sfp_wr;
    logic [PLRU_W-1:0] sfp_tree;
    logic sfp_double;
    logic slcp_wr;
    logic [PLRU_W-1:0] slcp_tree;
    logic slcp_double;
    logic plru_ce;
  } upd_t;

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
  logic s6_arrays_r;
  line_addr_t s6_addr_r;
  vb_id_t s6_vb_r;

  // S1
  localparam int STAGES = 5;
  logic [STAGES-1:0] stage_live;
  logic [STAGES-1:0][SF_SET_W-1:0] stage_sf_set;
  logic [STAGES-1:0][SLC_SET_W-1:0] stage_slc_set;
  stage_t s1;
  logic s1_go;
  logic pres_held;
  logic preq_held;
  logic pres_go;
  logic vpass_go;
  logic preq_go;
  logic snpq_block;
  logic vpass_mem_ok;
  logic [2:0] trk_in_flight;
  logic [3:0] wr_in_flight;
  logic [SNPQ_COUNT_W-1:0] snpq_count;

  // S3
  way_mask_t s3_lock_sf_r;
  way_mask_t s3_lock_slc_r;
  logic [PLRU_ROW_W-1:0] s3_sfp_word_r;
  logic [PLRU_ROW_W-1:0] s3_slcp_word_r;
  logic [PLRU_W-1:0] s3_sfp_tree;
  logic s3_sfp_single;
  logic s3_sfp_double;
  logic [PLRU_W-1:0] s3_slcp_tree;
  logic s3_slcp_single;
  logic s3_slcp_double;
  logic [PLRU_CHK_W-1:0] unused_sfp_syndrome;
  logic [PLRU_CHK_W-1:0] unused_slcp_syndrome;
  way_mask_t s3_sf_hit;
  way_mask_t s3_sf_live;
  way_mask_t s3_slc_hit;
  logic [VB_ENTRIES-1:0] s3_vb_match;
  sf_entry_t [WAYS-1:0] s3_sf_row;
  sf_entry_t s3_entry;

  // S4
  sf_entry_t [WAYS-1:0] s4_row_r;
  way_mask_t s4_hit_r;
  logic s4_hit_any_r;
  way_t s4_hit_way_r;
  sf_entry_t s4_entry_r;
  way_mask_t s4_live_r;
  way_mask_t s4_lock_r;
  logic s4_single_r;
  logic s4_double_r;
  logic s4_degraded_r;
  way_mask_t s4_slc_hit_r;
  logic [PLRU_W-1:0] s4_sfp_tree_r;
  logic s4_sfp_single_r;
  logic s4_sfp_double_r;
  logic [PLRU_W-1:0] s4_slcp_tree_r;
  logic s4_slcp_single_r;
  logic s4_slcp_double_r;
  logic [VB_ENTRIES-1:0] s4_vb_match_r;

  logic s4_hit;
  way_t s4_hit_way;
  sf_entry_t s4_entry;
  logic [SF_TAG_W-1:0] s4_tag;
  logic s4_bcast;
  logic s4_slc_hit;
  logic dec_need_line;
  logic dec_snp_valid;
  snp_op_e dec_snp_op;
  rnf_vec_t dec_snp_targets;
  logic dec_snp_ret_valid;
  rnf_idx_t dec_snp_ret_rn;
  logic dec_mem_rd;
  logic dec_mem_wr;
  logic dec_mem_full;
  logic dec_entry_wr;
  sf_entry_t dec_entry;
  logic dec_exp_snoop;
  logic dec_exp_mem;
  logic dec_exp_wdata;
  logic dec_send_dbid;
  rsp_op_e dec_dbid_op;
  logic dec_then_result;
  logic dec_then_compdata;
  logic dec_then_comp;
  resp_t dec_resp;
  resp_err_e dec_resp_err;
  flow_ctx_t dec_ctx;
  logic free_valid;
  way_t free_way;
  logic victim_valid;
  way_t victim_way;
  logic [PLRU_W-1:0] sfp_base;
  logic [PLRU_W-1:0] sfp_next;
  logic touch_valid;
  way_t touch_way;
  logic alloc;
  logic alloc_ok;
  way_t alloc_way;
  sf_entry_t victim;
  logic victim_move;
  logic is_request;
  logic [1:0] lines;
  logic [DB_LINE_W:0] db_left;
  logic [VB_ID_W:0] vb_left;
  logic [3:0] lack;
  logic [3:0] need;
  logic vb_wait;
  logic replay;
  logic go;
  act_t s4_act;
  upd_t s4_upd;

  // S5 and S6
  act_t s5_act_r;
  upd_t s5_upd_r;
  pass_out_t s6_out_r;
  upd_t s6_upd_r;
  logic s5_takes_entry;
  logic s5_takes_victim;
  logic [1:0] s5_take_count;
  logic s5_vb_alloc;
  logic s5_mem_rd;
  logic s5_mem_wr;
  db_line_t s5_entry_line;
  db_line_t s5_victim_line;
  logic s5_snp_valid;
  logic snpq_push;
  logic snpq_pop;
  logic snpq_ready;
  logic snpq_valid;
  logic [SNP_W-1:0] snpq_data;
  pass_out_t s6_out;

  // Lowest set bit of a way mask
  function automatic way_t first_way(input way_mask_t mask);
    way_t way;
    way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (mask[w]) way = way_t'(w);
    end
    return way;
  endfunction

  // Lowest live victim entry of a match mask
  function automatic vb_id_t first_vb(input logic [VB_ENTRIES-1:0] mask);
    vb_id_t idx;
    idx = '0;
    for (int v = VB_ENTRIES - 1; v >= 0; v--) begin
      if (mask[v]) idx = vb_id_t'(v);
    end
    return idx;
  endfunction

  // Ones in the victim-buffer free mask
  function automatic logic [VB_ID_W:0] count_free(input logic [VB_ENTRIES-1:0] live);
    logic [VB_ID_W:0] count;
    count = '0;
    for (int v = 0; v < VB_ENTRIES; v++) begin
      count = count + (VB_ID_W + 1)'(!live[v]);
    end
    return count;
  endfunction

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

  // Keep room in the snoop queue for every tracker pass already past S1, so S5 never stalls
  assign trk_in_flight = 3'(s2_valid_r && s2_r.trk) + 3'(s3_valid_r && s3_r.trk) +
                         3'(s4_valid_r && s4_r.trk) + 3'(s5_valid_r && s5_r.trk);
  assign snpq_block = ({1'b0, snpq_count} + 5'(trk_in_flight)) >= 5'(SNPQ_DEPTH);

  // Victim passes cannot replay, so they wait at S1 for a write slot that nothing ahead can take
  assign wr_in_flight = 4'(s2_valid_r) + 4'(s3_valid_r) + 4'(s4_valid_r) + 4'(s5_mem_wr);
  assign vpass_mem_ok = (5'(wr_in_flight) < i_memwr_free);

  // Arbitrate: result, then victim, then replay or request
  assign pres_go = o_init_done && i_pres_valid && !pres_held && !snpq_block;
  assign vpass_go = o_init_done && i_vpass_valid && vpass_mem_ok && !pres_go;
  assign preq_go = o_init_done && i_preq_valid && !preq_held && !snpq_block && !pres_go &&
                   !vpass_go;
  assign s1_go = pres_go || vpass_go || preq_go;

  assign o_pres_ready = pres_go;
  assign o_vpass_ready = vpass_go;
  assign o_preq_ready = preq_go;

  always_comb begin
    s1 = '0;
    if (pres_go) begin
      s1.trk = 1'b1;
      s1.arrays = 1'b1;
      s1.pass = i_pres;
    end else if (vpass_go) begin
      s1.pass.kind = PASS_VICTIM;
      s1.pass.addr = i_vpass.addr;
      s1.pass.has_line = 1'b1;
      s1.pass.line = i_vpass.line;
      s1.vb = i_vpass.vb;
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
    s6_arrays_r <= s5_r.arrays;
    s6_addr_r <= s5_r.pass.addr;
    s6_vb_r <= s5_r.vb;
  end

  // S2 read

  assign o_lock_sf_set  = s2_r.pass.addr[SF_SET_W-1:0];
  assign o_lock_slc_set = s2_r.pass.addr[SLC_SET_W-1:0];

  always_ff @(posedge i_clk) begin
    s3_lock_sf_r   <= i_lock_sf_mask;
    s3_lock_slc_r  <= i_lock_slc_mask;
    s3_sfp_word_r  <= i_sfp_rdata;
    s3_slcp_word_r <= i_slcp_rdata;
  end

  // S3 check

  // Correct both pLRU entries
  ehn_secded_dec #(
      .DATA_W(PLRU_W)
  ) u_sfp_dec (
      .i_data    (s3_sfp_word_r[PLRU_W-1:0]),
      .i_check   (s3_sfp_word_r[PLRU_ROW_W-1:PLRU_W]),
      .o_data    (s3_sfp_tree),
      .o_single  (s3_sfp_single),
      .o_double  (s3_sfp_double),
      .o_syndrome(unused_sfp_syndrome)
  );

  ehn_secded_dec #(
      .DATA_W(PLRU_W)
  ) u_slcp_dec (
      .i_data    (s3_slcp_word_r[PLRU_W-1:0]),
      .i_check   (s3_slcp_word_r[PLRU_ROW_W-1:PLRU_W]),
      .o_data    (s3_slcp_tree),
      .o_single  (s3_slcp_single),
      .o_double  (s3_slcp_double),
      .o_syndrome(unused_slcp_syndrome)
  );

  // Compare tags; a way with a double-bit error counts as invalid
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      s3_sf_row[w] = i_sf_double[w] ? '0 : i_sf_row[w];
      s3_sf_live[w] = (i_sf_row[w].state != SF_INVALID) && !i_sf_double[w];
      s3_sf_hit[w] = s3_sf_live[w] &&
                     (i_sf_row[w].tag == SF_TAG_W'(s3_r.pass.addr[LINE_ADDR_W-1:SF_SET_W]));
      s3_slc_hit[w] = i_slc_row[w].valid && !i_slc_double[w] &&
                      (i_slc_row[w].tag == SLC_TAG_W'(s3_r.pass.addr[LINE_ADDR_W-1:SLC_SET_W]));
    end
  end

  // Select the hit entry here, where the stage has room for the mux
  always_comb begin
    s3_entry = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (s3_sf_hit[w]) s3_entry = s3_entry | i_sf_row[w];
    end
  end

  // Compare the line with the victim buffer, skipping a victim pass's own entry
  always_comb begin
    for (int v = 0; v < VB_ENTRIES; v++) begin
      s3_vb_match[v] = i_vb_valid[v] && (i_vb_addr[v] == s3_r.pass.addr) &&
                       !(!s3_r.trk && s3_r.vb == vb_id_t'(v));
    end
  end

  always_ff @(posedge i_clk) begin
    s4_row_r <= s3_sf_row;
    s4_hit_r <= s3_sf_hit;
    s4_hit_any_r <= |s3_sf_hit;
    s4_hit_way_r <= first_way(s3_sf_hit);
    s4_entry_r <= s3_entry;
    s4_live_r <= s3_sf_live;
    s4_lock_r <= s3_lock_sf_r;
    s4_single_r <= |i_sf_single;
    s4_double_r <= |i_sf_double;
    s4_degraded_r <= i_sf_degraded;
    s4_slc_hit_r <= s3_slc_hit;
    s4_sfp_tree_r <= s3_sfp_tree;
    s4_sfp_single_r <= s3_sfp_single;
    s4_sfp_double_r <= s3_sfp_double;
    s4_slcp_tree_r <= s3_slcp_tree;
    s4_slcp_single_r <= s3_slcp_single;
    s4_slcp_double_r <= s3_slcp_double;
    s4_vb_match_r <= s3_vb_match;
  end

  // S4 decide

  assign s4_hit = s4_hit_any_r;
  assign s4_hit_way = s4_hit_way_r;
  assign s4_entry = s4_entry_r;
  assign s4_tag = SF_TAG_W'(s4_r.pass.addr[LINE_ADDR_W-1:SF_SET_W]);
  assign s4_bcast = s4_degraded_r || i_cfg.bcast_all;
  assign s4_slc_hit = (|s4_slc_hit_r) && !SLC_BYPASS;

  ehn_tagpipe_decide u_decide (
      .i_pass         (s4_r.pass),
      .i_hit          (s4_hit),
      .i_entry        (s4_entry),
      .i_bcast        (s4_bcast),
      .i_tag          (s4_tag),
      .o_need_line    (dec_need_line),
      .o_snp_valid    (dec_snp_valid),
      .o_snp_op       (dec_snp_op),
      .o_snp_targets  (dec_snp_targets),
      .o_snp_ret_valid(dec_snp_ret_valid),
      .o_snp_ret_rn   (dec_snp_ret_rn),
      .o_mem_rd       (dec_mem_rd),
      .o_mem_wr       (dec_mem_wr),
      .o_mem_full     (dec_mem_full),
      .o_entry_wr     (dec_entry_wr),
      .o_entry        (dec_entry),
      .o_exp_snoop    (dec_exp_snoop),
      .o_exp_mem      (dec_exp_mem),
      .o_exp_wdata    (dec_exp_wdata),
      .o_send_dbid    (dec_send_dbid),
      .o_dbid_op      (dec_dbid_op),
      .o_then_result  (dec_then_result),
      .o_then_compdata(dec_then_compdata),
      .o_then_comp    (dec_then_comp),
      .o_resp         (dec_resp),
      .o_resp_err     (dec_resp_err),
      .o_ctx          (dec_ctx)
  );

  // Pick a victim among unlocked ways; a reset pLRU entry starts from zero
  assign sfp_base = s4_sfp_double_r ? '0 : s4_sfp_tree_r;

  ehn_tagpipe_plru u_sf_plru (
      .i_tree        (sfp_base),
      .i_cand        (s4_live_r & ~s4_lock_r),
      .o_victim_valid(victim_valid),
      .o_victim      (victim_way),
      .i_touch_valid (touch_valid),
      .i_touch_way   (touch_way),
      .o_tree        (sfp_next)
  );

  assign free_valid = (s4_live_r != '1);
  assign free_way   = first_way(~s4_live_r);

  // Check resources and way locks
  always_comb begin
    alloc = !s4_hit && (dec_entry.state != SF_INVALID);
    alloc_way = free_valid ? free_way : victim_way;
    alloc_ok = free_valid || victim_valid;
    victim = s4_row_r[victim_way];
    victim_move = alloc && !free_valid && victim_valid && (victim.presence != '0);
    is_request = (s4_r.pass.kind == PASS_REQUEST);

    // Resources the pass needs, against what is left after the pass in S5
    lines = 2'(dec_need_line && !s4_r.pass.has_line) + 2'(victim_move);
    need = '0;
    need[LACK_VB] = victim_move;
    need[LACK_DB] = (lines != '0);
    need[LACK_MEMRD] = dec_mem_rd;
    need[LACK_MEMWR] = dec_mem_wr;
    db_left = i_db_free_count - (DB_LINE_W + 1)'(s5_take_count);
    vb_left = count_free(i_vb_valid) - (VB_ID_W + 1)'(s5_vb_alloc);
    lack = '0;
    lack[LACK_VB] = need[LACK_VB] && (vb_left == '0);
    lack[LACK_DB] = need[LACK_DB] && (db_left < (DB_LINE_W + 1)'(lines));
    lack[LACK_MEMRD] = need[LACK_MEMRD] && (i_memrd_free <= 6'(s5_mem_rd));
    lack[LACK_MEMWR] = need[LACK_MEMWR] && (i_memwr_free <= 5'(s5_mem_wr));
    if (is_request) begin
      lack = lack | (need & i_resv);
    end

    vb_wait = s4_r.trk && (s4_vb_match_r != '0);
    replay = s4_r.trk && !vb_wait && ((lack != '0) || (alloc && !alloc_ok));
    go = s4_r.trk && !vb_wait && !replay;
    touch_valid = go && (s4_hit || alloc);
    touch_way = s4_hit ? s4_hit_way : alloc_way;
  end

  // Settle the outcome and the updates
  always_comb begin
    s4_act = '0;
    s4_act.go = go;

    // Commands for S5
    s4_act.snp_valid = go && dec_snp_valid;
    s4_act.snp.owner = owner_t'(s4_r.pass.trk);
    s4_act.snp.addr = s4_r.pass.addr;
    s4_act.snp.opcode = dec_snp_op;
    s4_act.snp.targets = dec_snp_targets;
    s4_act.snp.ret_valid = dec_snp_ret_valid;
    s4_act.snp.ret_rn = dec_snp_ret_rn;
    s4_act.mem_rd = go && dec_mem_rd;
    s4_act.mem_wr = (go && dec_mem_wr) || (s4_valid_r && !s4_r.trk);
    s4_act.mem_full = s4_r.trk ? dec_mem_full : 1'b1;
    s4_act.take_entry = go && dec_need_line && !s4_r.pass.has_line;
    s4_act.take_victim = go && victim_move;
    s4_act.victim.addr = line_addr_t'({victim.tag, s4_r.pass.addr[SF_SET_W-1:0]});
    s4_act.victim.presence = victim.presence;
    s4_act.victim.owner = victim.owner;
    s4_act.victim.state = victim.state;

    // Outcome for the tracker
    s4_act.out.kind = s4_r.pass.kind;
    s4_act.out.trk = s4_r.pass.trk;
    s4_act.out.vb_wait = vb_wait;
    s4_act.out.vb_idx = first_vb(s4_vb_match_r);
    s4_act.out.replay = replay;
    s4_act.out.lack = replay ? lack : '0;
    s4_act.out.has_line = s4_r.pass.has_line;
    s4_act.out.line = s4_r.pass.line;
    s4_act.out.ctx = s4_r.pass.ctx;
    if (go) begin
      s4_act.out.exp_snoop = dec_exp_snoop;
      s4_act.out.exp_mem = dec_exp_mem;
      s4_act.out.exp_wdata = dec_exp_wdata;
      s4_act.out.send_dbid = dec_send_dbid;
      s4_act.out.dbid_op = dec_dbid_op;
      s4_act.out.then_result = dec_then_result;
      s4_act.out.then_compdata = dec_then_compdata;
      s4_act.out.then_comp = dec_then_comp;
      s4_act.out.resp = dec_resp;
      s4_act.out.resp_err = dec_resp_err;
      s4_act.out.ctx = dec_ctx;
      s4_act.out.line_handed = dec_mem_wr;
      s4_act.out.sf_lock = s4_hit || alloc;
      s4_act.out.sf_way = s4_hit ? s4_hit_way : alloc_way;
    end

    // Row and pLRU updates
    s4_upd = '0;
    s4_upd.sf_row = s4_row_r;
    // An unchanged hit way may take its own value again, which keeps the row compare off this path
    for (int w = 0; w < WAYS; w++) begin
      if (go && (s4_hit ? s4_hit_r[w] : (alloc && alloc_way == way_t'(w)))) begin
        s4_upd.sf_row[w] = dec_entry;
      end
    end
    s4_upd.sf_wr = s4_r.trk && ((go && dec_entry_wr) || s4_single_r || s4_double_r);
    s4_upd.degrade = s4_r.trk && s4_double_r;
    s4_upd.sfp_tree = sfp_next;
    s4_upd.sfp_double = s4_r.trk && s4_sfp_double_r;
    s4_upd.sfp_wr = s4_r.trk && (touch_valid || s4_sfp_single_r || s4_sfp_double_r);
    s4_upd.slcp_tree = s4_slcp_double_r ? '0 : s4_slcp_tree_r;
    s4_upd.slcp_double = s4_r.trk && s4_slcp_double_r;
    s4_upd.slcp_wr = s4_r.trk && (s4_slcp_single_r || s4_slcp_double_r);
    s4_upd.plru_ce = s4_r.trk && (s4_sfp_single_r || s4_slcp_single_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_act_r <= '0;
      s5_upd_r <= '0;
    end else begin
      s5_act_r <= s4_valid_r ? s4_act : '0;
      s5_upd_r <= s4_valid_r ? s4_upd : '0;
    end
  end

  // S5 dispatch

  assign s5_takes_entry = s5_valid_r && s5_act_r.take_entry;
  assign s5_takes_victim = s5_valid_r && s5_act_r.take_victim;
  assign s5_take_count = 2'(s5_takes_entry) + 2'(s5_takes_victim);
  assign s5_vb_alloc = s5_takes_victim;
  assign s5_mem_rd = s5_valid_r && s5_act_r.mem_rd;
  assign s5_mem_wr = s5_valid_r && s5_act_r.mem_wr;
  assign s5_entry_line = s5_r.pass.has_line ? s5_r.pass.line : i_db_take_line[0];
  assign s5_victim_line = s5_takes_entry ? i_db_take_line[1] : i_db_take_line[0];

  // Data-buffer lines, entry first
  assign o_db_take_valid[0] = s5_takes_entry || s5_takes_victim;
  assign o_db_take_owner[0] = s5_takes_entry ? owner_t'(s5_r.pass.trk) :
                                               owner_t'(TRK_ENTRIES) + owner_t'(i_vb_alloc_idx);
  assign o_db_take_valid[1] = s5_takes_entry && s5_takes_victim;
  assign o_db_take_owner[1] = owner_t'(TRK_ENTRIES) + owner_t'(i_vb_alloc_idx);

  // SF victim into the victim buffer
  assign o_vb_alloc_valid = s5_vb_alloc;
  always_comb begin
    o_vb_alloc = s5_act_r.victim;
    o_vb_alloc.line = s5_victim_line;
  end

  // Memory command
  assign o_mem_valid = s5_mem_rd || s5_mem_wr;
  assign o_mem.write = s5_act_r.mem_wr;
  assign o_mem.full = s5_act_r.mem_full;
  assign o_mem.trk = s5_r.pass.trk;
  assign o_mem.addr = s5_r.pass.addr;
  assign o_mem.line = s5_entry_line;

  // Snoop command, straight through when the queue is empty
  assign s5_snp_valid = s5_valid_r && s5_act_r.snp_valid;
  assign snpq_push = s5_snp_valid && (snpq_valid || !i_snp_ready);
  assign snpq_pop = snpq_valid && i_snp_ready;

  ehn_fifo #(
      .WIDTH(SNP_W),
      .DEPTH(SNPQ_DEPTH)
  ) u_snpq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(snpq_push),
      .o_push_ready(snpq_ready),
      .i_push_data (s5_act_r.snp),
      .o_pop_valid (snpq_valid),
      .i_pop_ready (snpq_pop),
      .o_pop_data  (snpq_data),
      .o_count     (snpq_count)
  );

  assign o_snp_valid = snpq_valid || s5_snp_valid;
  assign o_snp = snpq_valid ? snp_cmd_t'(snpq_data) : s5_act_r.snp;

  // Record the lines taken for S6
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_out_r <= '0;
      s6_upd_r <= '0;
    end else begin
      s6_out_r <= s5_act_r.out;
      if (s5_valid_r && s5_act_r.go) begin
        s6_out_r.has_line <= (s5_r.pass.has_line || s5_takes_entry) && !s5_act_r.mem_wr;
        s6_out_r.line <= s5_entry_line;
      end
      s6_upd_r <= s5_valid_r ? s5_upd_r : '0;
    end
  end

  // S6 write

  // A vb_wait whose victim entry left meanwhile would never be woken, so it is replayed at once
  always_comb begin
    s6_out = s6_out_r;
    if (s6_out_r.vb_wait && !i_vb_valid[s6_out_r.vb_idx]) begin
      s6_out.vb_wait = 1'b0;
      s6_out.replay = 1'b1;
      s6_out.lack = '0;
    end
  end

  assign o_out_valid = s6_valid_r && s6_trk_r;
  assign o_out = s6_out;

  assign o_vb_done_valid = s6_valid_r && !s6_trk_r;
  assign o_vb_done_idx = s6_vb_r;

  assign o_sf_wr_valid = s6_valid_r && s6_upd_r.sf_wr;
  assign o_sf_wr_set = s6_addr_r[SF_SET_W-1:0];
  assign o_sf_wr_row = s6_upd_r.sf_row;
  assign o_sf_degrade_valid = s6_valid_r && s6_upd_r.degrade;
  assign o_sf_degrade_set = s6_addr_r[SF_SET_W-1:0];

  // The SLC tag rows are never written in this build
  assign o_slc_wr_valid = 1'b0;
  assign o_slc_wr = '0;
  assign o_slc_dcmd_valid = 1'b0;
  assign o_slc_dcmd = '0;

  // pLRU writes, or the zero tree during the walk
  ehn_secded_enc #(
      .DATA_W(PLRU_W)
  ) u_sfp_enc (
      .i_data (init_busy_r ? '0 : s6_upd_r.sfp_tree),
      .o_check(o_sfp_wdata[PLRU_ROW_W-1:PLRU_W])
  );

  assign o_sfp_wdata[PLRU_W-1:0] = init_busy_r ? '0 : s6_upd_r.sfp_tree;
  assign o_sfp_we = init_busy_r || (s6_valid_r && s6_upd_r.sfp_wr);
  assign o_sfp_waddr = init_busy_r ? init_idx_r[SF_SET_W-1:0] : s6_addr_r[SF_SET_W-1:0];

  ehn_secded_enc #(
      .DATA_W(PLRU_W)
  ) u_slcp_enc (
      .i_data (init_busy_r ? '0 : s6_upd_r.slcp_tree),
      .o_check(o_slcp_wdata[PLRU_ROW_W-1:PLRU_W])
  );

  assign o_slcp_wdata[PLRU_W-1:0] = init_busy_r ? '0 : s6_upd_r.slcp_tree;
  assign o_slcp_we = (init_busy_r && (init_idx_r < INIT_W'(SLC_SETS))) ||
                     (s6_valid_r && s6_upd_r.slcp_wr);
  assign o_slcp_waddr = init_busy_r ? init_idx_r[SLC_SET_W-1:0] : s6_addr_r[SLC_SET_W-1:0];

  // Errors
  always_comb begin
    o_err_valid = s6_valid_r && (s6_upd_r.sfp_double || s6_upd_r.slcp_double);
    o_err.sev = ERR_SEV_UNCORR;
    o_err.addr = addr_t'({s6_addr_r, LINE_OFF_W'(0)});
    o_err.info = '0;
    o_err.info[31:28] = s6_upd_r.sfp_double ? INFO_SF_PLRU : INFO_SLC_PLRU;
    o_err.info[SF_SET_W-1:0] = s6_upd_r.sfp_double ? s6_addr_r[SF_SET_W-1:0] :
                                                     SF_SET_W'(s6_addr_r[SLC_SET_W-1:0]);
  end

  always_comb begin
    o_ce = '0;
    o_ce[CE_PLRU] = s6_valid_r && s6_upd_r.plru_ce;
  end

  assign o_idle = o_init_done && !s2_valid_r && !s3_valid_r && !s4_valid_r && !s5_valid_r &&
                  !s6_valid_r && !snpq_valid;

  // Inputs this build does not use
  logic unused_inputs;
  assign unused_inputs = ^{s3_lock_slc_r, i_slc_single, i_slc_dcmd_ready, i_slc_ddone_valid,
                           i_slc_ddone, i_vb_avail, s4_slc_hit, snpq_ready, unused_sfp_syndrome,
                           unused_slcp_syndrome, i_cfg};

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

  a_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_snp_valid && !i_snp_ready |=> o_snp_valid && $stable(
      o_snp
  ))
  else $error("snoop command dropped or changed before it was taken");

  a_snpq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snpq_push |-> snpq_ready)
  else $error("snoop queue overflow");

  a_no_pass_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_init_done |-> !s1_go)
  else $error("pass taken during the initialization walk");

  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done)
  else $error("init done fell without reset");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_pres_ready, o_preq_ready, o_vpass_ready}
  ))
  else $error("more than one pass taken in a cycle");

  a_sf_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r |-> $onehot0(s4_hit_r))
  else $error("line found in more than one SF way");

  a_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_sf_rd_valid && o_sf_wr_valid |-> o_sf_rd_set[1:0] != o_sf_wr_set[1:0])
  else $error("SF read and write to one bank in one cycle");

  a_db_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_db_take_valid[0] |-> i_db_free_count >= (DB_LINE_W + 1)'(s5_take_count))
  else $error("data-buffer line taken from an empty pool");

  a_db_take_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_db_take_valid[1] |-> o_db_take_valid[0]);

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

  a_out_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_valid |-> $onehot0(
      {o_out.vb_wait, o_out.replay}
  ))
  else $error("outcome both cancelled and replayed");

  a_vpass_no_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s4_valid_r && !s4_r.trk |-> s4_vb_match_r == '0)
  else $error("victim pass matched another victim entry");

  a_no_slc_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_slc_dcmd_valid);
`endif

endmodule
