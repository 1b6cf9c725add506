// Tag-pipe read and check stages

module ehn_tagpipe_check
  import ehn_pkg::*;
  import ehn_tagpipe_pkg::*;
#(
    parameter  int SLC_SETS  = SLC_SETS_FULL,
    parameter  int SF_SETS   = SF_SETS_FULL,
    localparam int SLC_SET_W = $clog2(SLC_SETS),
    localparam int SF_SET_W  = $clog2(SF_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // S2: pLRU entries and way locks
    input logic [PLRU_ROW_W-1:0] i_sfp_rdata,
    input logic [PLRU_ROW_W-1:0] i_slcp_rdata,
    input way_mask_t i_lock_sf_mask,
    input way_mask_t i_lock_slc_mask,

    // S3: the pass, its rows and the victim buffer
    input logic i_s3_valid,
    input stage_t i_s3,
    input sf_entry_t [WAYS-1:0] i_sf_row,
    input way_mask_t i_sf_single,
    input way_mask_t i_sf_double,
    input logic i_sf_degraded,
    input slc_tag_entry_t [WAYS-1:0] i_slc_row,
    input way_mask_t i_slc_single,
    input way_mask_t i_slc_double,
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input line_addr_t [VB_ENTRIES-1:0] i_vb_addr,
    input logic i_fenced,
    output look_t o_look,
    output prep_t o_prep,
    output snoop_facts_t o_snoop
);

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
  flow_ctx_t s3_ctx;
  logic [NODE_ID_W:0] s3_target_offset;
  logic s3_target_in_range;
  rnf_idx_t s3_target;
  rnf_vec_t s3_target_bit;
  way_mask_t s3_view_held;
  way_mask_t s3_view_owner;
  way_mask_t s3_view_sole;
  way_mask_t s3_view_others;
  way_mask_t s3_current_others;
  way_mask_t s3_target_owner;
  logic s3_stash;
  way_mask_t s3_snoop_owner;
  way_mask_t s3_snoop_holders;

  // S2 read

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

  always_ff @(posedge i_clk) begin
    s3_lock_sf_r <= i_lock_sf_mask;
    s3_lock_slc_r <= i_lock_slc_mask;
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
                     (i_sf_row[w].tag == SF_TAG_W'(i_s3.pass.addr[LINE_ADDR_W-1:SF_SET_W]));
      s3_slc_hit[w] = s3_slc_keep[w] &&
                      (i_slc_row[w].tag == SLC_TAG_W'(i_s3.pass.addr[LINE_ADDR_W-1:SLC_SET_W]));
    end
  end

  // Find the stash target: an RN-F other than the requester, with stash acceptance on
  always_comb begin
    s3_target_offset = {1'b0, i_s3.pass.stash_nid} - {1'b0, i_cfg.rnf_base};
    s3_target_in_range = !s3_target_offset[NODE_ID_W] &&
        (s3_target_offset[NODE_ID_W-1:0] < NODE_ID_W'(NUM_RNF));
    s3_target = rnf_idx_t'(s3_target_offset);
    s3_target_bit = rnf_vec_t'(1) << s3_target;
  end

  // Work out for every way how a StashOnce sees the entry, with the requester dropped
  // and the target standing in for it, so that S4 only selects
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      s3_view_held[w] = (i_sf_row[w].presence & ~s3_req_bit) != '0;
      s3_view_owner[w] = (i_sf_row[w].state == SF_UNIQUE || i_sf_row[w].state == SF_OWNED) &&
          i_sf_row[w].presence[i_sf_row[w].owner] && !s3_req_bit[i_sf_row[w].owner];
      s3_view_sole[w] = (i_sf_row[w].presence & ~s3_req_bit) ==
          (rnf_vec_t'(1) << i_sf_row[w].owner);
      s3_view_others[w] = (i_sf_row[w].presence & ~s3_req_bit & ~s3_target_bit) != '0;
      s3_current_others[w] = (i_sf_row[w].presence & ~s3_target_bit) != '0;
      s3_target_owner[w] = (i_sf_row[w].state == SF_UNIQUE || i_sf_row[w].state == SF_OWNED) &&
          s3_target_bit[i_sf_row[w].owner];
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
      s3_vb_match[v] = i_vb_valid[v] && (i_vb_addr[v] == i_s3.pass.addr) &&
                       !(!i_s3.trk && i_s3.vb == vb_id_t'(v));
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
      .i_valid       (i_s3_valid && i_s3.trk),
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
  assign s3_group = (32'(i_s3.pass.rn) < NUM_RN) ? i_cfg.group_of[i_s3.pass.rn] : 2'd0;
  assign s3_allow = i_cfg.way_mask[s3_group];
  assign s3_slc_free = s3_allow & ~s3_slc_valid;
  assign s3_slcp_base = s3_slcp_double_r ? '0 : s3_slcp_tree_r;

  ehn_tagpipe_plru u_slc_victim (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_s3_valid && i_s3.trk),
      .i_tree        (s3_slcp_base),
      .i_cand        (s3_allow & s3_slc_valid & ~s3_lock_slc_r),
      .o_victim_valid(s3_slc_victim_valid),
      .o_victim      (s3_slc_victim_way),
      .i_touch_valid (1'b0),
      .i_touch_way   ('0),
      .o_tree        (unused_s3_slc_tree)
  );

  assign s3_alloc_way = (s3_slc_free != '0) ? first_way(s3_slc_free) : s3_slc_victim_way;

  assign s3_req_bit   = i_s3.pass.is_rnf ? (rnf_vec_t'(1) << i_s3.pass.rn[RNF_IDX_W-1:0]) : '0;

  always_comb begin
    o_look = '0;
    o_look.row = s3_sf_row;
    o_look.hit_any = |s3_sf_hit;
    o_look.hit_way = first_way(s3_sf_hit);
    o_look.entry = s3_entry;
    o_look.live = s3_sf_live;
    o_look.lock = s3_lock_sf_r;
    o_look.held = s3_sf_held;
    o_look.free_valid = s3_free_valid;
    o_look.free_way = first_way(~s3_sf_live);
    o_look.victim_valid = s3_victim_valid;
    o_look.victim_way = s3_victim_way;
    o_look.sf_single = |i_sf_single;
    o_look.sf_double = |i_sf_double;
    o_look.degraded = i_sf_degraded;
    o_look.slc_hit = s3_slc_hit;
    o_look.slc_row = s3_slc_row;
    o_look.slc_fix = (i_slc_single != '0) || (i_slc_double != '0);
    o_look.slc_lock = s3_lock_slc_r;
    o_look.slc_bad = s3_slc_bad;
    // The pass that finds the error treats its set as fenced already
    o_look.fenced = i_fenced || s3_slc_bad;
    o_look.slc_hit_any = |s3_slc_hit;
    o_look.slc_hit_way = first_way(s3_slc_hit);
    o_look.slc_hit_entry = s3_slc_entry;
    o_look.policy = i_cfg.policy[s3_group];
    o_look.allow_any = (s3_allow != '0);
    o_look.alloc_valid = (s3_slc_free != '0) || s3_slc_victim_valid;
    o_look.alloc_way = s3_alloc_way;
    o_look.alloc_dirty = (s3_slc_free == '0) && s3_slc_row[s3_slc_victim_way].dirty;
    o_look.alloc_addr = line_addr_t'({
      s3_slc_row[s3_slc_victim_way].tag, i_s3.pass.addr[SLC_SET_W-1:0]
    });
    o_look.sfp_tree = s3_sfp_base;
    o_look.sfp_single = s3_sfp_single_r;
    o_look.sfp_double = s3_sfp_double_r;
    o_look.slcp_tree = s3_slcp_base;
    o_look.slcp_single = s3_slcp_single_r;
    o_look.slcp_double = s3_slcp_double_r;
    o_look.vb_match = s3_vb_match;
    o_look.req_bit = s3_req_bit;

    // Give S4 the facts about the other holders, worked out for every way beside the compare
    o_look.others_any = (s3_sf_hit & s3_sf_others) != '0;
    o_look.owner_other = (s3_sf_hit & s3_sf_owner_other) != '0;
    o_look.owner_vec = s3_owner_vec;
    o_look.sd_vec = rnf_vec_t'(1) << i_s3.pass.snp.sd_owner;
    o_look.data_vec = rnf_vec_t'(1) << i_s3.pass.snp.data_src;
    o_look.view_held = (s3_sf_hit & s3_view_held) != '0;
    o_look.view_owner = (s3_sf_hit & s3_view_owner) != '0;
    o_look.view_sole = (s3_sf_hit & s3_view_sole) != '0;
    o_look.view_others = (s3_sf_hit & s3_view_others) != '0;
    o_look.current_others = (s3_sf_hit & s3_current_others) != '0;
    o_look.target_owner = (s3_sf_hit & s3_target_owner) != '0;
  end

  // S3 decode for S4

  assign s3_ctx   = i_s3.pass.ctx;
  assign s3_stash = i_s3.stash_write || i_s3.stash_once;

  always_comb begin
    o_prep = '0;

    // Classify the pass
    o_prep.first = (s3_ctx.phase == CTX_FIRST) && !s3_ctx.fill;
    o_prep.excl_load = i_s3.pass.excl && is_read(i_s3.pass.opcode);
    o_prep.grant_op = i_s3.pass.is_rnf &&
        (i_s3.pass.opcode inside {REQ_READ_CLEAN, REQ_READ_SHARED, REQ_READ_NOT_SHARED_DIRTY});
    o_prep.fwd_unique = !o_prep.first && s3_ctx.fwd && i_s3.pass.snp_valid &&
        i_s3.pass.snp.fwded && (i_s3.pass.snp.fwd_state[1:0] == RESP_UC[1:0]);
    o_prep.is_request = (i_s3.pass.kind == PASS_REQUEST);
    o_prep.may_claim = !(i_s3.pass.kind inside {PASS_RESULT, PASS_VICTIM});
    o_prep.atomic = is_atomic(i_s3.pass.opcode);
    o_prep.cmo = i_s3.pass.opcode inside {REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID};
    o_prep.read_unique = (i_s3.pass.opcode == REQ_READ_UNIQUE);
    o_prep.clean_shared = (i_s3.pass.opcode == REQ_CLEAN_SHARED);
    o_prep.make_invalid = (i_s3.pass.opcode == REQ_MAKE_INVALID);
    o_prep.snp_data = i_s3.pass.snp_valid && i_s3.pass.snp.got_data;

    // A ReadUnique whose memory read went with the snoops holds memory data when no snoop
    // data came back
    o_prep.fill_now = s3_ctx.fill || (o_prep.read_unique && !o_prep.first && s3_ctx.mem_rd &&
                                      !o_prep.snp_data);

    // Decode the SF trust, the direct transfers and the SLC policy
    o_prep.untrusted = o_look.degraded || o_look.sf_double || i_cfg.bcast_all;
    o_prep.dct_ok = i_cfg.dct_en && !o_look.fenced && !s3_stash;
    o_prep.dmt_ok = i_cfg.dmt_en && !o_look.fenced && !s3_stash;
    o_prep.dwt_ok = i_cfg.dwt_en && !o_look.fenced && !s3_stash;
    o_prep.may_alloc_read = (o_look.policy == ALLOC_ALL) && o_look.allow_any && !o_look.fenced;
    o_prep.may_alloc_dirty = (o_look.policy != ALLOC_NONE) && o_look.allow_any && !o_look.fenced;
    o_prep.blind = o_prep.untrusted || s3_ctx.untrusted;
    o_prep.stash_target = s3_target;
    o_prep.stash_target_bit = s3_target_bit;
    o_prep.stash_target_ok = i_s3.pass.stash_nid_valid && s3_target_in_range &&
        (i_s3.pass.stash_nid != i_s3.pass.src_id) && i_cfg.stash_en[s3_target];
  end

  // Tell the decision table whether the flow snoops the owner or the other holders,
  // where a blind flow snoops every other RN-F, and whether a trusted owner may forward,
  // never for an exclusive. A StashOnce shows the table its target in place of the
  // requester.
  always_comb begin
    o_snoop.snoop_owner = o_prep.blind || ((s3_sf_hit & s3_snoop_owner) != '0);
    o_snoop.snoop_holders = o_prep.blind || ((s3_sf_hit & s3_snoop_holders) != '0);
    o_snoop.fwd_ok = o_prep.dct_ok && !o_prep.blind && !(i_s3.pass.excl && !s3_stash);
  end

  // Work out the snoop facts for every way beside the compare. A blind flow snoops
  // all anyway, so the StashOnce view is taken here as if the set were trusted.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      if (i_s3.stash_once) begin
        s3_snoop_owner[w] = (o_prep.first ? s3_view_owner[w] :
                             (i_sf_row[w].state == SF_UNIQUE || i_sf_row[w].state == SF_OWNED)) &&
            !s3_target_owner[w];
        s3_snoop_holders[w] = o_prep.first ? s3_view_others[w] : s3_current_others[w];
      end else begin
        s3_snoop_owner[w] = s3_sf_owner_other[w];
        s3_snoop_holders[w] = s3_sf_others[w];
      end
    end
  end

  // Fields that other stages use
  logic unused_fields;
  assign unused_fields = ^{i_cfg, i_s3, s3_ctx};

  // Assertions

`ifndef SYNTHESIS
  a_sf_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s3_valid |-> $onehot0(s3_sf_hit))
  else $error("line found in more than one SF way");
`endif

endmodule
