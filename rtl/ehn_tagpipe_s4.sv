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
  logic touch_any;
  way_t touch_way;
  logic alloc;
  way_t alloc_way;
  logic alloc_ok;
  logic victim_held;
  logic victim_move;
  logic is_request;
  logic claimed;
  logic [1:0] lines;
  logic [DB_LINE_W:0] db_left;
  logic [VB_ID_W:0] vb_left;
  logic [3:0] lack;
  logic [1:0][3:0] lack_by_move;
  logic [3:0] lack_alloc;
  logic [3:0] need;
  logic blocked;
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
      .i_req_bit      (i_look.req_bit),
      .i_others_any   (i_look.others_any),
      .i_owner_other  (i_look.owner_other),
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

  // Check resources and way locks. The lack is worked out both with and without a
  // victim move, and the late allocation decision only picks one of them.
  always_comb begin
    alloc_way = i_look.free_valid ? i_look.free_way : i_look.victim_way;
    alloc_ok = i_look.free_valid || i_look.victim_valid;
    victim_held = !i_look.free_valid && i_look.victim_valid && i_look.held[i_look.victim_way];
    alloc = !i_look.hit_any && (dec_entry.state != SF_INVALID);
    victim_move = alloc && victim_held;
    is_request = (i_stage.pass.kind == PASS_REQUEST);

    // Requests and replays leave a write slot to a victim pass that waits or is under way
    claimed = (i_stage.pass.kind != PASS_RESULT) && i_victim_wr_claim;

    // Resources the pass needs, against what is left after the pass in S5
    db_left = i_db_free_count - (DB_LINE_W + 1)'(i_s5_take_count);
    vb_left = count_free(i_vb_valid) - (VB_ID_W + 1)'(i_s5_vb_alloc);
    for (int move = 0; move < 2; move++) begin
      lines = 2'(dec_need_line && !i_stage.pass.has_line) + 2'(move);
      need = '0;
      need[LACK_VB] = (move != 0);
      need[LACK_DB] = (lines != '0);
      need[LACK_MEMRD] = dec_mem_rd;
      need[LACK_MEMWR] = dec_mem_wr;
      lack_by_move[move] = '0;
      lack_by_move[move][LACK_VB] = need[LACK_VB] && (vb_left == '0);
      lack_by_move[move][LACK_DB] = need[LACK_DB] && (db_left < (DB_LINE_W + 1)'(lines));
      lack_by_move[move][LACK_MEMRD] = need[LACK_MEMRD] && (i_memrd_free <= 6'(i_s5_mem_rd));
      lack_by_move[move][LACK_MEMWR] = need[LACK_MEMWR] &&
          ((i_memwr_free <= 5'(i_s5_mem_wr)) || claimed);
      if (is_request) begin
        lack_by_move[move] = lack_by_move[move] | (need & i_resv);
      end
    end
    lack_alloc = lack_by_move[victim_held];
    lack = alloc ? lack_alloc : lack_by_move[0];

    vb_wait = trk && (i_look.vb_match != '0);
    blocked = alloc ? ((lack_alloc != '0) || !alloc_ok) : (lack_by_move[0] != '0);
    replay = trk && !vb_wait && blocked;
    go = trk && !vb_wait && !replay;
    touch_any = i_look.hit_any || alloc;
    touch_way = i_look.hit_any ? i_look.hit_way : alloc_way;
  end

  // Settle the outcome and the updates
  always_comb begin
    o_act = '0;
    o_act.go = go;

    // Commands for S5, which sends those of a tracker pass only if the pass goes
    o_act.snp_valid = dec_snp_valid;
    o_act.snp.owner = owner_t'(i_stage.pass.trk);
    o_act.snp.addr = i_stage.pass.addr;
    o_act.snp.opcode = dec_snp_op;
    o_act.snp.targets = dec_snp_targets;
    o_act.snp.ret_valid = dec_snp_ret_valid;
    o_act.snp.ret_all = dec_snp_ret_all;
    o_act.snp.ret_rn = dec_snp_ret_rn;
    o_act.mem_rd = dec_mem_rd;
    o_act.mem_wr = dec_mem_wr || !i_stage.trk;
    o_act.mem_full = i_stage.trk ? dec_mem_full : 1'b1;
    o_act.take_entry = dec_need_line && !i_stage.pass.has_line;
    o_act.take_victim = victim_move;
    o_act.victim.addr = line_addr_t'({
      i_look.row[i_look.victim_way].tag, i_stage.pass.addr[SF_SET_W-1:0]
    });
    o_act.victim.presence = i_look.row[i_look.victim_way].presence;
    o_act.victim.owner = i_look.row[i_look.victim_way].owner;
    o_act.victim.state = i_look.row[i_look.victim_way].state;

    // Outcome for the tracker, and the one that S5 sends instead if the pass goes
    o_act.out.kind = i_stage.pass.kind;
    o_act.out.trk = i_stage.pass.trk;
    o_act.out.has_line = i_stage.pass.has_line;
    o_act.out.line = i_stage.pass.line;
    o_act.out.ctx = i_stage.pass.ctx;
    o_act.taken = o_act.out;
    o_act.out.vb_wait = vb_wait;
    o_act.out.vb_idx = first_vb(i_look.vb_match);
    o_act.out.replay = replay;
    o_act.out.lack = replay ? lack : '0;
    o_act.taken.exp_snoop = dec_exp_snoop;
    o_act.taken.exp_mem = dec_exp_mem;
    o_act.taken.exp_wdata = dec_exp_wdata;
    o_act.taken.send_dbid = dec_send_dbid;
    o_act.taken.dbid_op = dec_dbid_op;
    o_act.taken.then_result = dec_then_result;
    o_act.taken.then_compdata = dec_then_compdata;
    o_act.taken.then_comp = dec_then_comp;
    o_act.taken.resp = dec_resp;
    o_act.taken.resp_err = dec_resp_err;
    o_act.taken.ctx = dec_ctx;
    o_act.taken.line_handed = dec_mem_wr;
    o_act.taken.sf_lock = i_look.hit_any || alloc;
    o_act.taken.sf_way = touch_way;

    // Row and pLRU updates, built into rows in S5 where the way takes the new entry
    // only if the pass goes
    o_upd = '0;
    o_upd.sf_fix = trk && (i_look.sf_single || i_look.sf_double);
    for (int w = 0; w < WAYS; w++) begin
      o_upd.sf_ways[w] = touch_any && (touch_way == way_t'(w));
    end
    o_upd.sf_entry = dec_entry;
    o_upd.sf_row = i_look.row;
    o_upd.degrade = trk && i_look.sf_double;
    o_upd.sfp_tree = i_look.sfp_tree;
    o_upd.sfp_touch = touch_any;
    o_upd.sfp_way = touch_way;
    o_upd.sfp_double = trk && i_look.sfp_double;
    o_upd.sfp_fix = trk && (i_look.sfp_single || i_look.sfp_double);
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

  a_claim_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go && claimed |-> !o_act.mem_wr)
  else $error("request or replay took a write slot claimed by a victim pass");

  a_victim_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go && o_act.take_victim |-> !i_look.lock[i_look.victim_way] &&
                   i_look.live[i_look.victim_way])
  else $error("locked or empty way moved to the victim buffer");

  a_alloc_way_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go && alloc |-> !i_look.live[alloc_way] ||
                   (!i_look.lock[alloc_way] && !i_look.free_valid))
  else $error("allocation into a locked way while an invalid way was left");

  // S5 finds a row change by comparing the new entry with the way it replaces
  a_change_in_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go |-> dec_entry_wr == (touch_any && dec_entry != i_look.row[touch_way]))
  else $error("entry change differs from the compare with the replaced way");

  a_double_degrades :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trk && i_look.sf_double |-> o_upd.sf_fix && o_upd.degrade)
  else $error("double-bit error in the SF row not written back and degraded");
`endif

endmodule
