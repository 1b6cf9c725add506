// Tag-pipe decision stage

module ehn_tagpipe_s4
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
    input logic i_alu_room,
    input logic i_valid,
    input stage_t i_stage,
    input look_t i_look,
    input prep_t i_prep,
    input snoop_facts_t i_snoop,
    input copy_t i_copy,
    // Copies of the first-pass flag and the stash classes for the stash unit
    input logic i_stash_first,
    input logic i_stash_write,
    input logic i_stash_once,
    input logic [3:0] i_resv,
    input logic i_victim_wr_claim,
    input logic [5:0] i_memrd_free,
    input logic [4:0] i_memwr_free,
    input logic [DB_LINE_W:0] i_db_free_count,
    input logic i_vb_avail,
    input logic i_vb_open_two,
    input logic [1:0] i_s5_take_count,
    input logic i_s5_vb_alloc,
    input logic i_s5_mem_rd,
    input logic i_s5_mem_wr,
    input logic [1:0] i_cmd_room,
    output act_t o_act,
    output upd_t o_upd
);

  logic trk;
  pass_req_t stash_pass;
  pass_req_t decide_pass;
  logic [SF_TAG_W-1:0] tag;
  logic dec_valid;
  flow_dec_t table_dec;
  flow_dec_t dec;
  logic stash;
  pass_req_t table_pass;
  sf_entry_t table_entry;
  rnf_vec_t table_owner_vec;
  rnf_vec_t table_req_bit;
  logic table_others_any;
  logic table_owner_other;
  pass_req_t slc_pass;
  logic excl_load;
  logic excl_load_done;
  logic read_grant;
  logic alu_short;
  logic touch_any;
  way_t touch_way;
  logic alloc;
  way_t alloc_way;
  logic alloc_ok;
  logic victim_held;
  logic victim_move;
  logic is_request;
  logic claimed;
  logic [DB_LINE_W:0] db_left;
  logic [3:0] db_short;
  logic memrd_short;
  logic memwr_short;
  logic vb_short;
  logic [3:0] lack;
  logic [1:0][3:0] lack_by_move;
  logic [3:0] lack_alloc;
  logic vb_wait;
  logic replay;
  logic go;
  logic victim_pass;
  slc_dec_t slc;
  logic alloc_fits;
  logic slc_alloc;
  logic mem_rd;
  logic mem_wr;
  logic cmds_short;
  logic line_need;
  logic [3:0] db_over;
  logic memrd_over;
  logic memwr_over;
  logic vb_over;
  logic claim_wait;
  logic [2:0] lines_ge;
  logic slc_floor;
  logic slc_db_with_line;
  logic slc_db_alone;
  logic slc_fits_early;
  logic blocked_alloc;
  logic blocked_keep;
  logic slc_alloc_keep;
  logic table_entry_valid;
  logic current_valid;
  logic stash_pull;
  logic entry_valid;
  entry_pick_e entry_pick;
  sf_entry_t stash_entry;
  sf_entry_t stash_sole;
  rnf_vec_t stash_left;

  assign trk = i_valid && i_stage.trk;

  // Fields that S1 and S5 use
  logic unused_fields;
  assign unused_fields = ^{i_stage.arrays, i_stage.may_write, i_stage.vb, i_look.slc_hit,
                           i_look.slc_fix, i_look.slc_row, dec.exp_mem, stash};
  assign victim_pass = i_valid && !i_stage.trk && !i_stage.maint;
  assign tag = SF_TAG_W'(i_stage.pass.addr[LINE_ADDR_W-1:SF_SET_W]);

  assign dec_valid = trk;

  // Give the stash unit its own copy of the context and opcode
  always_comb begin
    stash_pass = i_stage.pass;
    stash_pass.ctx = i_copy.stash_ctx;
    stash_pass.opcode = i_copy.stash_opcode;
  end

  // Stash requests show the table the plain request they extend, and never go direct.
  // The table reads the context, opcode and exclusive flag from copies that hold what
  // the stash unit passes on.
  always_comb begin
    decide_pass = table_pass;
    decide_pass.ctx = i_copy.table_ctx;
    decide_pass.opcode = i_copy.table_opcode;
    decide_pass.excl = i_copy.table_excl;
  end

  ehn_stash u_stash (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_valid            (trk),
      .i_first            (i_stash_first),
      .i_target_ok        (i_prep.stash_target_ok),
      .i_target           (i_prep.stash_target),
      .i_target_bit       (i_prep.stash_target_bit),
      .i_stash_write      (i_stash_write),
      .i_stash_once       (i_stash_once),
      .i_pass             (stash_pass),
      .i_look             (i_look),
      .i_blind            (i_prep.blind),
      .i_tag              (tag),
      .o_stash            (stash),
      .o_table_pass       (table_pass),
      .o_table_entry      (table_entry),
      .o_table_owner_vec  (table_owner_vec),
      .o_table_req_bit    (table_req_bit),
      .o_table_others_any (table_others_any),
      .o_table_owner_other(table_owner_other),
      .i_table            (table_dec),
      .o_dec              (dec),
      .o_slc_pass         (slc_pass)
  );

  ehn_tagpipe_decide u_decide (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (dec_valid),
      .i_first        (i_prep.first),
      .i_blind        (i_prep.blind),
      .i_op           (i_copy.table_op),
      .i_pass         (decide_pass),
      .i_hit          (i_look.hit_any),
      .i_entry        (table_entry),
      .i_untrusted    (i_prep.untrusted),
      .i_tag          (tag),
      .i_req_bit      (table_req_bit),
      .i_others_any   (table_others_any),
      .i_owner_other  (table_owner_other),
      .i_owner_vec    (table_owner_vec),
      .i_sd_vec       (i_look.sd_vec),
      .i_data_vec     (i_look.data_vec),
      .i_dct_ok       (i_prep.dct_ok),
      .i_snoop_owner  (i_snoop.snoop_owner),
      .i_snoop_holders(i_snoop.snoop_holders),
      .i_fwd_ok       (i_snoop.fwd_ok),
      .i_dmt_ok       (i_prep.dmt_ok),
      .i_dwt_ok       (i_prep.dwt_ok),
      .i_slc_hit      (i_look.slc_hit_any),
      .i_slc_alloc    (i_prep.may_alloc_read),
      .o_need_line    (table_dec.need_line),
      .o_need_operand (table_dec.need_operand),
      .o_snp_valid    (table_dec.snp_valid),
      .o_snp_op       (table_dec.snp_op),
      .o_snp_targets  (table_dec.snp_targets),
      .o_snp_ret_valid(table_dec.snp_ret_valid),
      .o_snp_ret_all  (table_dec.snp_ret_all),
      .o_snp_ret_rn   (table_dec.snp_ret_rn),
      .o_mem_rd       (table_dec.mem_rd),
      .o_mem_wr       (table_dec.mem_wr),
      .o_mem_full     (table_dec.mem_full),
      .o_entry_wr     (table_dec.entry_wr),
      .o_entry        (table_dec.entry),
      .o_entry_valid  (table_entry_valid),
      .o_exp_snoop    (table_dec.exp_snoop),
      .o_exp_mem      (table_dec.exp_mem),
      .o_exp_wdata    (table_dec.exp_wdata),
      .o_send_dbid    (table_dec.send_dbid),
      .o_dbid_op      (table_dec.dbid_op),
      .o_then_result  (table_dec.then_result),
      .o_then_compdata(table_dec.then_compdata),
      .o_then_comp    (table_dec.then_comp),
      .o_resp         (table_dec.resp),
      .o_resp_err     (table_dec.resp_err),
      .o_ctx          (table_dec.ctx),
      .o_direct       (table_dec.direct),
      .o_dmt          (table_dec.dmt),
      .o_dwt          (table_dec.dwt),
      .o_exp_monitor  (table_dec.exp_monitor),
      .o_exp_alu      (table_dec.exp_alu),
      .o_monitor_valid(table_dec.monitor_valid),
      .o_monitor_op   (table_dec.monitor_op),
      .o_alu_valid    (table_dec.alu_valid)
  );

  assign table_dec.comp_now = 1'b0;
  assign table_dec.to_stash = 1'b0;

  ehn_tagpipe_slcdec #(
      .SLC_SETS(SLC_SETS)
  ) u_slcdec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (trk),
      .i_victim       (victim_pass),
      .i_maint        (i_valid && i_stage.maint),
      .i_m            (i_stage.m),
      .i_pass         (slc_pass),
      .i_look         (i_look),
      .i_prep         (i_prep),
      .i_mem_rd       (dec.mem_rd),
      .i_mem_wr       (dec.mem_wr),
      .i_mem_full     (dec.mem_full),
      .i_cmd_room     (i_cmd_room),
      .i_then_result  (dec.then_result),
      .i_then_compdata(dec.then_compdata),
      .i_then_comp    (dec.then_comp),
      .i_resp         (dec.resp),
      .i_ctx          (dec.ctx),
      .o_dec          (slc)
  );

  // Follow the stash unit's choice of SF entry, so that its last change to the table's
  // entry is made in S5, and tell whether the entry lists a holder beside the entry
  // itself, which takes the SF allocation off the shape of the entry. Every holder
  // that the stash unit adds makes a valid entry.
  always_comb begin
    current_valid = (i_look.entry.state != SF_INVALID);
    stash_pull = i_stage.pass.snp_valid && i_stage.pass.snp.data_pull;
    stash_sole = '0;
    stash_sole.state = SF_UNIQUE;
    stash_sole.tag = tag;
    stash_sole.presence = i_prep.stash_target_bit;
    stash_sole.owner = i_prep.stash_target;
    stash_left = (i_look.entry.presence & ~i_prep.stash_target_bit) |
        (i_stage.pass.snp.kept & i_prep.stash_target_bit);
    entry_pick = ENTRY_STASH;
    stash_entry = i_look.entry;
    if (!(i_stage.stash_write || i_stage.stash_once) || i_copy.stash_ctx.fill) begin
      entry_pick = ENTRY_TABLE;
      entry_valid = table_entry_valid;
    end else if (i_copy.stash_ctx.stash) begin
      if (stash_pull) begin
        if (i_stage.stash_write || (i_copy.stash_ctx.stash_resp == RESP_UC)) begin
          stash_entry = stash_sole;
        end
        entry_valid = i_stage.stash_write || (i_copy.stash_ctx.stash_resp == RESP_UC) ||
            current_valid;
      end else begin
        stash_entry = shape(stash_left, (i_look.entry.state == SF_UNIQUE) ||
                            (i_look.entry.state == SF_OWNED), i_look.entry.owner,
                            i_look.owner_vec, tag);
        entry_valid = (stash_left != '0);
      end
    end else if (i_copy.stash_ctx.stash_fill) begin
      entry_valid = current_valid;
    end else if (i_stage.stash_once && !(i_prep.first ? i_prep.stash_target_ok :
                                          !i_copy.stash_ctx.stash_fill)) begin
      stash_entry = table_entry;
      entry_valid = (table_entry.state != SF_INVALID);
    end else if (i_copy.stash_ctx.stash_offer) begin
      entry_valid = current_valid;
    end else if (i_stage.stash_once && table_dec.ctx.completed && !i_copy.stash_ctx.completed) begin
      entry_valid = current_valid;
    end else if (i_stage.stash_once) begin
      if (i_prep.first) begin
        stash_entry = add_holder(table_entry, i_prep.stash_target_bit, tag);
      end else begin
        entry_pick = ENTRY_TABLE;
      end
      entry_valid = i_prep.first || table_entry_valid;
    end else if (i_prep.stash_target_ok) begin
      entry_pick = ENTRY_ADDED;
      entry_valid = 1'b1;
    end else begin
      entry_pick = ENTRY_TABLE;
      entry_valid = table_entry_valid;
    end
  end

  // An exclusive load is decided by the pass that sends its CompData
  assign excl_load = i_prep.excl_load;
  assign excl_load_done = excl_load && slc.then_compdata;

  // A read that grants UC or UD empties the line's other monitor slots, in the pass that
  // sends its CompData or sees the owner's SnpRespFwded
  assign read_grant = trk && i_prep.grant_op &&
      (slc.then_compdata ? (dec.resp[1:0] == RESP_UC[1:0]) : i_prep.fwd_unique);

  // Find each shortage against what is left after the pass in S5. These come from
  // registers only, so the late needs of the pass just pick one.
  always_comb begin
    db_left = i_db_free_count - (DB_LINE_W + 1)'(i_s5_take_count);
    for (int count = 1; count <= 4; count++) begin
      db_short[count-1] = (db_left < (DB_LINE_W + 1)'(count));
    end
    memrd_short = (i_memrd_free <= 6'(i_s5_mem_rd));
    memwr_short = (i_memwr_free <= 5'(i_s5_mem_wr));
    vb_short = i_s5_vb_alloc ? !i_vb_open_two : !i_vb_avail;
  end

  // Check resources and way locks. The lack is worked out both with and without a
  // victim move, and the late allocation decision only picks one of them.
  always_comb begin
    alloc_way = i_look.free_valid ? i_look.free_way : i_look.victim_way;
    alloc_ok = i_look.free_valid || i_look.victim_valid;
    victim_held = !i_look.free_valid && i_look.victim_valid && i_look.held[i_look.victim_way];
    alloc = trk && !i_look.hit_any && entry_valid;
    victim_move = alloc && victim_held;
    is_request = i_prep.is_request;

    // Requests and replays leave a write slot to a victim pass that waits or is under way
    claimed = i_prep.may_claim && i_victim_wr_claim;

    // Resources the pass needs, against what is left after the pass in S5. Every
    // shortage is worked out from registers first, with the reserve of a request
    // folded in, so that the late needs of the decision only select among them. The
    // data-buffer lines are compared as thresholds of the three late line needs.
    mem_rd = slc.mem_rd;
    mem_wr = slc.mem_wr || slc.write_back;
    line_need = dec.need_line && !i_stage.pass.has_line;
    cmds_short = slc.cmd_valid && (i_cmd_room == '0);
    for (int count = 1; count <= 4; count++) begin
      db_over[count-1] = db_short[count-1] || (is_request && i_resv[LACK_DB]);
    end
    memrd_over = memrd_short || (is_request && i_resv[LACK_MEMRD]);
    memwr_over = memwr_short || (is_request && i_resv[LACK_MEMWR]);
    vb_over = vb_short || (is_request && i_resv[LACK_VB]);

    // A write slot held back for a victim pass frees with the victim entry, and the
    // pass itself may write the SLC instead of memory, so wait for the entry
    claim_wait = claimed && !memwr_short;

    lines_ge[0] = line_need || dec.need_operand || slc.write_back;
    lines_ge[1] = (line_need && dec.need_operand) || (line_need && slc.write_back) ||
        (dec.need_operand && slc.write_back);
    lines_ge[2] = line_need && dec.need_operand && slc.write_back;

    // Lack with and without a victim move, which takes a victim entry and one more line
    for (int move = 0; move < 2; move++) begin
      lack_by_move[move] = '0;
      lack_by_move[move][LACK_VB] = ((move != 0) && vb_over) || (mem_wr && claim_wait);
      lack_by_move[move][LACK_MEMRD] = mem_rd && memrd_over;
      lack_by_move[move][LACK_MEMWR] = mem_wr && memwr_over;
    end
    lack_by_move[0][LACK_DB] = (lines_ge[0] && db_over[0]) || (lines_ge[1] && db_over[1]) ||
        (lines_ge[2] && db_over[2]);
    lack_by_move[1][LACK_DB] = db_over[0] || (lines_ge[0] && db_over[1]) ||
        (lines_ge[1] && db_over[2]) || (lines_ge[2] && db_over[3]);
    lack_alloc = lack_by_move[victim_held];
    lack = alloc ? lack_alloc : lack_by_move[0];

    // Allocate in place of the memory write: the line's own WRITE, and for a dirty
    // victim a VICTIM command, a data-buffer line and a memory write slot. All but the
    // line the pass itself may need and the memory read are known from registers.
    slc_floor = (is_request || victim_pass) && i_resv[LACK_DB];
    slc_db_with_line = (i_look.alloc_dirty ? db_short[1] : db_short[0]) || slc_floor;
    slc_db_alone = i_look.alloc_dirty && (db_short[0] || slc_floor);
    slc_fits_early = i_look.alloc_valid && (i_cmd_room >= 2'd1 + 2'(i_look.alloc_dirty)) &&
        !(i_look.alloc_dirty && (memwr_short || claimed ||
                                 ((is_request || victim_pass) && i_resv[LACK_MEMWR])));
    alloc_fits = slc_fits_early && !(mem_rd && memrd_short) &&
        !(line_need ? slc_db_with_line : slc_db_alone);
    slc_alloc_keep = slc.alloc_want && alloc_fits;
    slc_alloc = slc_alloc_keep && !alloc;

    // An atomic compute that finds the data buffer's port taken replays at once
    alu_short = dec.alu_valid && !i_alu_room;

    // Settle the block both with and without an SF allocation, which is known last. An
    // SLC allocation is tried only without one, and clears the block.
    vb_wait = trk && (i_look.vb_match != '0);
    blocked_alloc = (lack_alloc != '0) || !alloc_ok || cmds_short || alu_short;
    blocked_keep = !slc_alloc_keep && ((lack_by_move[0] != '0) || cmds_short || alu_short);
    replay = trk && !vb_wait && (alloc ? blocked_alloc : blocked_keep);
    go = trk && !vb_wait && (alloc ? !blocked_alloc : !blocked_keep);
    touch_any = i_look.hit_any || alloc;
    touch_way = i_look.hit_any ? i_look.hit_way : alloc_way;
  end

  // Settle the outcome and the updates
  always_comb begin
    o_act = '0;
    o_act.go = go;

    // Commands for S5, which sends those of a tracker pass only if the pass goes
    o_act.snp_valid = dec.snp_valid;
    o_act.snp.owner = owner_t'(i_stage.pass.trk);
    o_act.snp.addr = i_stage.pass.addr;
    o_act.snp.opcode = dec.snp_op;
    o_act.snp.targets = dec.snp_targets;
    o_act.snp.ret_valid = dec.snp_ret_valid;
    o_act.snp.ret_all = dec.snp_ret_all;
    o_act.snp.ret_rn = dec.snp_ret_rn;
    o_act.snp.fwd_nid = i_stage.pass.src_id;
    o_act.snp.fwd_txn_id = i_stage.pass.txn_id;
    o_act.mem_rd = mem_rd;
    o_act.mem_wr = slc.mem_wr && !slc_alloc;
    o_act.mem_full = i_stage.trk ? dec.mem_full : !(victim_pass && i_stage.pass.snp.data_ptl);
    o_act.mem_fenced = !o_act.mem_full && i_look.fenced;
    // A direct read takes no line, though the resource check above still asks for one
    o_act.take_entry = dec.need_line && !i_stage.pass.has_line && !dec.dmt;
    o_act.take_operand = dec.need_operand;
    o_act.mem_direct = dec.direct || dec.dmt || dec.dwt;

    // Monitor operation; an exclusive load sets its slot in the pass that sends the data
    o_act.monitor_valid = dec.monitor_valid || excl_load_done || read_grant;
    o_act.monitor.op = dec.monitor_valid ? dec.monitor_op :
        excl_load_done ? MONITOR_EXCL_READ : MONITOR_UNIQUE_GRANT;
    o_act.monitor.grant = read_grant;
    o_act.monitor.slot = {i_stage.pass.rn[RNF_IDX_W-1:0], i_stage.pass.lpid};
    o_act.monitor.addr = i_stage.pass.addr;
    o_act.monitor.trk = i_stage.pass.trk;

    // Atomic compute on the entry's line and operand line
    o_act.alu_valid = dec.alu_valid;
    o_act.alu.trk = i_stage.pass.trk;
    o_act.alu.opcode = i_stage.pass.opcode;
    o_act.alu.op = i_stage.pass.atomic_op;
    o_act.alu.size = i_stage.pass.size;
    o_act.alu.offset = i_stage.pass.offset;
    o_act.alu.line = i_stage.pass.line;
    o_act.alu.operand_line = i_stage.pass.operand_line;
    o_act.alu.old_poisoned = slc.alu_poisoned;
    o_act.take_victim = victim_move;
    o_act.victim.addr = line_addr_t'({
      i_look.row[i_look.victim_way].tag, i_stage.pass.addr[SF_SET_W-1:0]
    });
    o_act.victim.presence = i_look.row[i_look.victim_way].presence;
    o_act.victim.owner = i_look.row[i_look.victim_way].owner;
    o_act.victim.state = i_look.row[i_look.victim_way].state;

    // SLC data commands. An allocation is applied in S5, so that its choice is off the
    // wide select of the commands here.
    o_act.slc_wr_mem = slc.write_back || (slc_alloc && i_look.alloc_dirty);
    o_act.take_slc_line = o_act.slc_wr_mem;
    o_act.slc_wb_addr = slc.write_back ? i_stage.pass.addr : i_look.alloc_addr;
    for (int c = 0; c < 2; c++) begin
      o_act.cmd[c].trk  = i_stage.pass.trk;
      o_act.cmd[c].set  = SLC_SET_W_MAX'(i_stage.pass.addr[SLC_SET_W-1:0]);
      o_act.cmd[c].way  = slc.cmd_way;
      o_act.cmd[c].addr = i_stage.pass.addr;
    end

    // A scrub step with no room in the command queue is skipped, as for a locked way
    o_act.cmd_count = (i_stage.maint && cmds_short) ? 2'd0 : 2'(slc.cmd_valid);
    o_act.cmd[0].op = slc.cmd_op;
    o_act.cmd[0].trk_valid = i_stage.trk && (slc.cmd_op != SLC_DCMD_VICTIM);

    // A write merges into the poison bits that S6 writes, a read delivers the bits it found
    o_act.cmd[0].poison = (slc.cmd_op == SLC_DCMD_WRITE || i_stage.maint) ?
        slc.row_entry.poison : i_look.slc_hit_entry.poison;
    if (i_stage.maint) begin
      o_act.cmd[0].set = i_stage.m.set;
      o_act.cmd[0].addr = line_addr_t'({
        i_look.slc_row[i_stage.m.way].tag, i_stage.m.set[SLC_SET_W-1:0]
      });
    end

    // Allocation in place of the memory write: the line's own WRITE, and for a dirty
    // victim a VICTIM ahead of it
    o_act.slc_alloc = slc_alloc;
    o_act.alloc_way = i_look.alloc_way;
    o_act.alloc_dirty = i_look.alloc_dirty;
    o_act.alloc_addr = i_look.alloc_addr;
    o_act.alloc_poison = i_look.slc_row[i_look.alloc_way].poison;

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
    o_act.out.lack = lack;
    o_act.taken.exp_snoop = dec.exp_snoop;
    o_act.taken.exp_mem = mem_rd || (dec.dwt && dec.mem_wr);
    o_act.taken.exp_wdata = dec.exp_wdata;
    o_act.taken.send_dbid = dec.send_dbid;
    o_act.taken.dbid_op = dec.dbid_op;
    o_act.taken.then_result = slc.then_result;
    o_act.taken.then_compdata = slc.then_compdata && !dec.dmt;
    o_act.taken.then_comp = dec.then_comp;
    o_act.taken.resp = dec.resp;
    o_act.taken.resp_err = slc.poisoned ? RESP_ERR_DERR :
        (excl_load_done && dec.resp_err == RESP_ERR_OK) ? RESP_ERR_EXOK : dec.resp_err;
    o_act.taken.direct = dec.direct || dec.dmt;
    o_act.taken.dwt = dec.dwt;
    o_act.taken.comp_now = dec.comp_now;
    o_act.taken.to_stash = dec.to_stash && o_act.taken.then_compdata;
    o_act.taken.exp_monitor = dec.exp_monitor;
    o_act.taken.exp_alu = dec.exp_alu;
    o_act.taken.has_operand = i_stage.pass.has_operand;
    o_act.taken.operand_line = i_stage.pass.operand_line;
    o_act.taken.ctx = slc.ctx;
    o_act.taken.line_handed = slc.mem_wr;
    o_act.taken.exp_slc = slc.exp_slc;
    o_act.taken.slc_lock = slc.lock;
    o_act.taken.slc_way = slc.lock_way;
    o_act.taken.sf_way = touch_way;

    // Row and pLRU updates, built into rows in S5 where the way takes the new entry
    // only if the pass goes
    o_upd = '0;
    o_upd.sf_fix = i_valid && (i_look.sf_single || i_look.sf_double);
    for (int w = 0; w < WAYS; w++) begin
      o_upd.sf_ways[w] = (touch_way == way_t'(w));
    end
    o_upd.sf_entry = table_dec.entry;
    o_upd.sf_pick = entry_pick;
    o_upd.sf_stash_entry = stash_entry;
    o_upd.sf_target_bit = i_prep.stash_target_bit;
    o_upd.sf_row = i_look.row;
    o_upd.degrade = i_valid && (i_look.sf_double || (i_stage.maint &&
                                                      i_stage.m.kind == MAINT_CONTAIN));
    o_upd.sfp_tree = i_look.sfp_tree;
    o_upd.sfp_touch = touch_any;
    o_upd.sfp_way = touch_way;

    // Every pass reads both pLRU entries, so every pass counts and writes back what
    // it corrected, whether or not it goes
    o_upd.sfp_double = i_valid && i_look.sfp_double;
    o_upd.sfp_fix = i_valid && (i_look.sfp_single || i_look.sfp_double);
    o_upd.slcp_tree = i_look.slcp_double ? '0 : i_look.slcp_tree;
    o_upd.slcp_double = i_valid && i_look.slcp_double;
    o_upd.slcp_wr = i_valid && (i_look.slcp_single || i_look.slcp_double);
    o_upd.plru_ce = i_valid ? (2'(i_look.sfp_single) + 2'(i_look.slcp_single)) : 2'd0;
    o_upd.slcp_touch = (trk || victim_pass) && slc.touch;
    o_upd.slcp_way = slc.cmd_way;
    o_upd.slc_fix = i_valid && i_look.slc_fix;
    o_upd.slc_way_valid = slc.row_valid;
    o_upd.slc_way = slc.row_way;
    o_upd.slc_entry = slc.row_entry;
    o_upd.slc_alloc_entry = slc.alloc_entry;
    o_upd.slc_row = i_look.slc_row;
  end

  // Assertions

`ifndef SYNTHESIS
  a_one_monitor_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trk |-> !(dec.monitor_valid && (excl_load_done || read_grant)))
  else $error("two monitor operations from one pass");

  a_operand_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go && o_act.take_operand |-> o_act.take_entry && !o_act.take_victim &&
                   !o_act.take_slc_line)
  else $error("operand line taken beside a victim line");

  a_one_memory_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && (go || !trk) |-> $onehot0(
      {o_act.mem_rd, o_act.mem_wr, o_act.slc_wr_mem}
  ))
  else $error("more than one memory command from one pass");

  a_two_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go |-> 3'(o_act.take_entry) + 3'(o_act.take_victim) + 3'(o_act.take_slc_line) +
                   3'(o_act.take_operand) <= 3'd2)
  else $error("more than two data-buffer lines taken by one pass");

  a_slc_victim_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go && slc_alloc && i_look.slc_row[i_look.alloc_way].valid |->
                   !i_look.slc_lock[i_look.alloc_way])
  else $error("SLC line of a live transaction chosen as a victim");

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trk |-> $onehot({vb_wait, replay, go}))
  else $error("pass not exactly one of cancelled, replayed or taken");

  a_claim_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go && claimed |-> !o_act.mem_wr && !o_act.slc_wr_mem)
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
                   go |-> dec.entry_wr == (touch_any && dec.entry != i_look.row[touch_way]))
  else $error("entry change differs from the compare with the replaced way");

  a_entry_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> dec.entry == ((entry_pick == ENTRY_TABLE) ? table_dec.entry :
                                             (entry_pick == ENTRY_ADDED) ?
                                             add_holder(table_dec.entry, i_prep.stash_target_bit, tag) :
                                             stash_entry))
  else $error("SF entry picked for S5 differs from the stash unit's");

  a_entry_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trk |-> entry_valid == (dec.entry.state != SF_INVALID))
  else $error("entry validity differs from the decided entry");

  a_double_degrades :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trk && i_look.sf_double |-> o_upd.sf_fix && o_upd.degrade)
  else $error("double-bit error in the SF row not written back and degraded");
`endif

endmodule
