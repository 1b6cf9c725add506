// Tag-pipe decision stage

module ehn_tagpipe_s4
  import ehn_pkg::*;
  import ehn_tagpipe_pkg::*;
#(
    parameter  int SF_SETS  = SF_SETS_FULL,
    localparam int SF_SET_W = $clog2(SF_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_bcast_all,
    input logic i_valid,
    input stage_t i_stage,
    input look_t i_look,
    input logic [3:0] i_resv,
    input logic i_victim_wr_claim,
    input logic [5:0] i_memrd_free,
    input logic [4:0] i_memwr_free,
    input logic [DB_LINE_W:0] i_db_free_count,
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input logic [1:0] i_s5_take_count,
    input logic i_s5_vb_alloc,
    input logic i_s5_mem_rd,
    input logic i_s5_mem_wr,
    output act_t o_act,
    output upd_t o_upd
);

  logic trk;
  logic untrusted;
  logic [SF_TAG_W-1:0] tag;
  logic dec_valid;
  logic dec_need_line;
  logic dec_snp_valid;
  snp_op_e dec_snp_op;
  rnf_vec_t dec_snp_targets;
  logic dec_snp_ret_valid;
  logic dec_snp_ret_all;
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
  logic claimed;
  logic [1:0] lines;
  logic [DB_LINE_W:0] db_left;
  logic [VB_ID_W:0] vb_left;
  logic [3:0] lack;
  logic [3:0] need;
  logic vb_wait;
  logic replay;
  logic go;

  assign trk = i_valid && i_stage.trk;

  // Fields that S1 and S5 use
  logic unused_fields;
  assign unused_fields = ^{i_stage.arrays, i_stage.may_write, i_stage.vb, i_look.slc_hit};
  assign tag = SF_TAG_W'(i_stage.pass.addr[LINE_ADDR_W-1:SF_SET_W]);

  // Trust no SF entry in a degraded set, in a row with a way lost now, or under broadcast
  assign untrusted = i_look.degraded || i_look.sf_double || i_bcast_all;
  assign dec_valid = trk;

  ehn_tagpipe_decide u_decide (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (dec_valid),
      .i_pass         (i_stage.pass),
      .i_hit          (i_look.hit_any),
      .i_entry        (i_look.entry),
      .i_untrusted    (untrusted),
      .i_tag          (tag),
      .o_need_line    (dec_need_line),
      .o_snp_valid    (dec_snp_valid),
      .o_snp_op       (dec_snp_op),
      .o_snp_targets  (dec_snp_targets),
      .o_snp_ret_valid(dec_snp_ret_valid),
      .o_snp_ret_all  (dec_snp_ret_all),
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
  assign sfp_base = i_look.sfp_double ? '0 : i_look.sfp_tree;

  ehn_tagpipe_plru u_sf_plru (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (trk),
      .i_tree        (sfp_base),
      .i_cand        (i_look.live & ~i_look.lock),
      .o_victim_valid(victim_valid),
      .o_victim      (victim_way),
      .i_touch_valid (touch_valid),
      .i_touch_way   (touch_way),
      .o_tree        (sfp_next)
  );

  assign free_valid = (i_look.live != '1);
  assign free_way   = first_way(~i_look.live);

  // Check resources and way locks
  always_comb begin
    alloc = !i_look.hit_any && (dec_entry.state != SF_INVALID);
    alloc_way = free_valid ? free_way : victim_way;
    alloc_ok = free_valid || victim_valid;
    victim = i_look.row[victim_way];
    victim_move = alloc && !free_valid && victim_valid && (victim.presence != '0);
    is_request = (i_stage.pass.kind == PASS_REQUEST);

    // Requests and replays leave a write slot to a victim pass that waits or is under way
    claimed = (i_stage.pass.kind != PASS_RESULT) && i_victim_wr_claim;

    // Resources the pass needs, against what is left after the pass in S5
    lines = 2'(dec_need_line && !i_stage.pass.has_line) + 2'(victim_move);
    need = '0;
    need[LACK_VB] = victim_move;
    need[LACK_DB] = (lines != '0);
    need[LACK_MEMRD] = dec_mem_rd;
    need[LACK_MEMWR] = dec_mem_wr;
    db_left = i_db_free_count - (DB_LINE_W + 1)'(i_s5_take_count);
    vb_left = count_free(i_vb_valid) - (VB_ID_W + 1)'(i_s5_vb_alloc);
    lack = '0;
    lack[LACK_VB] = need[LACK_VB] && (vb_left == '0);
    lack[LACK_DB] = need[LACK_DB] && (db_left < (DB_LINE_W + 1)'(lines));
    lack[LACK_MEMRD] = need[LACK_MEMRD] && (i_memrd_free <= 6'(i_s5_mem_rd));
    lack[LACK_MEMWR] = need[LACK_MEMWR] && ((i_memwr_free <= 5'(i_s5_mem_wr)) || claimed);
    if (is_request) begin
      lack = lack | (need & i_resv);
    end

    vb_wait = trk && (i_look.vb_match != '0);
    replay = trk && !vb_wait && ((lack != '0) || (alloc && !alloc_ok));
    go = trk && !vb_wait && !replay;
    touch_valid = go && (i_look.hit_any || alloc);
    touch_way = i_look.hit_any ? i_look.hit_way : alloc_way;
  end

  // Settle the outcome and the updates
  always_comb begin
    o_act = '0;
    o_act.go = go;

    // Commands for S5
    o_act.snp_valid = go && dec_snp_valid;
    o_act.snp.owner = owner_t'(i_stage.pass.trk);
    o_act.snp.addr = i_stage.pass.addr;
    o_act.snp.opcode = dec_snp_op;
    o_act.snp.targets = dec_snp_targets;
    o_act.snp.ret_valid = dec_snp_ret_valid;
    o_act.snp.ret_all = dec_snp_ret_all;
    o_act.snp.ret_rn = dec_snp_ret_rn;
    o_act.mem_rd = go && dec_mem_rd;
    o_act.mem_wr = (go && dec_mem_wr) || (i_valid && !i_stage.trk);
    o_act.mem_full = i_stage.trk ? dec_mem_full : 1'b1;
    o_act.take_entry = go && dec_need_line && !i_stage.pass.has_line;
    o_act.take_victim = go && victim_move;
    o_act.victim.addr = line_addr_t'({victim.tag, i_stage.pass.addr[SF_SET_W-1:0]});
    o_act.victim.presence = victim.presence;
    o_act.victim.owner = victim.owner;
    o_act.victim.state = victim.state;

    // Outcome for the tracker
    o_act.out.kind = i_stage.pass.kind;
    o_act.out.trk = i_stage.pass.trk;
    o_act.out.vb_wait = vb_wait;
    o_act.out.vb_idx = first_vb(i_look.vb_match);
    o_act.out.replay = replay;
    o_act.out.lack = replay ? lack : '0;
    o_act.out.has_line = i_stage.pass.has_line;
    o_act.out.line = i_stage.pass.line;
    o_act.out.ctx = i_stage.pass.ctx;
    if (go) begin
      o_act.out.exp_snoop = dec_exp_snoop;
      o_act.out.exp_mem = dec_exp_mem;
      o_act.out.exp_wdata = dec_exp_wdata;
      o_act.out.send_dbid = dec_send_dbid;
      o_act.out.dbid_op = dec_dbid_op;
      o_act.out.then_result = dec_then_result;
      o_act.out.then_compdata = dec_then_compdata;
      o_act.out.then_comp = dec_then_comp;
      o_act.out.resp = dec_resp;
      o_act.out.resp_err = dec_resp_err;
      o_act.out.ctx = dec_ctx;
      o_act.out.line_handed = dec_mem_wr;
      o_act.out.sf_lock = i_look.hit_any || alloc;
      o_act.out.sf_way = i_look.hit_any ? i_look.hit_way : alloc_way;
    end

    // Row and pLRU updates
    o_upd = '0;
    o_upd.sf_row = i_look.row;
    // An unchanged hit way may take its own value again, which keeps the row compare off this path
    for (int w = 0; w < WAYS; w++) begin
      if (go && (i_look.hit_any ? i_look.hit[w] : (alloc && alloc_way == way_t'(w)))) begin
        o_upd.sf_row[w] = dec_entry;
      end
    end
    o_upd.sf_wr = trk && ((go && dec_entry_wr) || i_look.sf_single || i_look.sf_double);
    o_upd.degrade = trk && i_look.sf_double;
    o_upd.sfp_tree = sfp_next;
    o_upd.sfp_double = trk && i_look.sfp_double;
    o_upd.sfp_wr = trk && (touch_valid || i_look.sfp_single || i_look.sfp_double);
    o_upd.slcp_tree = i_look.slcp_double ? '0 : i_look.slcp_tree;
    o_upd.slcp_double = trk && i_look.slcp_double;
    o_upd.slcp_wr = trk && (i_look.slcp_single || i_look.slcp_double);
    o_upd.plru_ce = trk && (i_look.sfp_single || i_look.slcp_single);
  end

  // Assertions

`ifndef SYNTHESIS
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trk |-> $onehot({vb_wait, replay, go}))
  else $error("pass not exactly one of cancelled, replayed or taken");

  a_replay_takes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trk && !go |-> !o_act.snp_valid && !o_act.mem_rd && !o_act.mem_wr &&
                   !o_act.take_entry && !o_act.take_victim)
  else $error("pass that did not go took a resource");

  a_claim_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trk && claimed |-> !o_act.mem_wr)
  else $error("request or replay took a write slot claimed by a victim pass");

  a_victim_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_act.take_victim |-> !i_look.lock[victim_way] && i_look.live[victim_way])
  else $error("locked or empty way moved to the victim buffer");

  a_double_degrades :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trk && i_look.sf_double |-> o_upd.sf_wr && o_upd.degrade)
  else $error("double-bit error in the SF row not written back and degraded");
`endif

endmodule
