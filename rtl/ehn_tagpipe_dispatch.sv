// Tag-pipe dispatch and write stages

module ehn_tagpipe_dispatch
  import ehn_pkg::*;
  import ehn_tagpipe_pkg::*;
#(
    parameter  int SLC_SETS     = SLC_SETS_FULL,
    parameter  int SF_SETS      = SF_SETS_FULL,
    parameter  int SNPQ_DEPTH   = 8,
    parameter  int DQ_DEPTH     = 4,
    localparam int SLC_SET_W    = $clog2(SLC_SETS),
    localparam int DQ_COUNT_W   = $clog2(DQ_DEPTH + 1),
    localparam int SF_SET_W     = $clog2(SF_SETS),
    localparam int SNPQ_COUNT_W = $clog2(SNPQ_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decision from S4 and the passes in S5 and S6
    input logic i_s4_valid,
    input act_t i_act,
    input upd_t i_upd,
    input logic i_s5_valid,
    input stage_t i_s5,
    input logic i_s6_valid,
    input logic i_s6_trk,
    input logic i_s6_maint,
    input line_addr_t i_s6_addr,
    input vb_id_t i_s6_vb,

    // Initialization walk of the pLRU arrays
    input logic i_init_busy,
    input logic [SF_SET_W-1:0] i_init_sf_set,
    input logic i_init_slc_valid,
    input logic [SLC_SET_W-1:0] i_init_slc_set,

    // What S5 takes, for the S4 check
    output logic [1:0] o_s5_take_count,
    output logic o_s5_vb_alloc,
    output logic o_s5_mem_rd,
    output logic o_s5_mem_wr,
    output logic [SNPQ_COUNT_W-1:0] o_snpq_count,
    output logic o_snpq_valid,
    output logic [1:0] o_s5_cmd_count,
    output logic [DQ_COUNT_W-1:0] o_dq_count,

    // Outcome and victim passes
    output logic o_out_valid,
    output pass_out_t o_out,
    output logic o_vb_done_valid,
    output vb_id_t o_vb_done_idx,
    output logic o_vb_done_slc,
    output way_t o_vb_done_way,

    // Commands
    output logic o_snp_valid,
    output snp_cmd_t o_snp,
    input logic i_snp_ready,
    output logic o_mem_valid,
    output mem_cmd_t o_mem,
    input db_line_t [1:0] i_db_take_line,
    output logic [1:0] o_db_take_valid,
    output owner_t [1:0] o_db_take_owner,
    output line_addr_t [1:0] o_db_take_addr,
    output logic o_db_take_operand,
    output logic o_db_fence_valid,
    output db_line_t o_db_fence_line,
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input owner_t i_vb_alloc_owner,
    output logic o_vb_alloc_valid,
    output vb_alloc_t o_vb_alloc,
    output logic o_slc_dcmd_valid,
    output slc_dcmd_t o_slc_dcmd,
    input logic i_slc_dcmd_ready,
    output logic o_monitor_valid,
    output monitor_req_t o_monitor,
    output logic o_alu_cmd_valid,
    output alu_cmd_t o_alu_cmd,
    input logic i_alu_cmd_ready,
    output logic o_alu_room,

    // Array writes
    output logic o_sf_wr_valid,
    output logic [SF_SET_W-1:0] o_sf_wr_set,
    output sf_entry_t [WAYS-1:0] o_sf_wr_row,
    output logic o_sf_degrade_valid,
    output logic [SF_SET_W-1:0] o_sf_degrade_set,
    output logic o_slc_wr_valid,
    output slc_wr_t o_slc_wr,
    output logic o_sfp_we,
    output logic [SF_SET_W-1:0] o_sfp_waddr,
    output logic [PLRU_ROW_W-1:0] o_sfp_wdata,
    output logic o_slcp_we,
    output logic [SLC_SET_W-1:0] o_slcp_waddr,
    output logic [PLRU_ROW_W-1:0] o_slcp_wdata,

    // Errors
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic [CE_SOURCES-1:0] o_ce
);

  localparam int SNP_W = $bits(snp_cmd_t);
  localparam logic [3:0] INFO_SF_PLRU = 4'h1;
  localparam logic [3:0] INFO_SLC_PLRU = 4'h2;

  act_t s5_act_r;
  upd_t s5_upd_r;
  act_t s5_act;
  upd_t s5_upd;
  wr_t s5_wr;
  way_mask_t s5_ways;
  logic s5_touch;
  sf_entry_t s5_replaced;
  sf_entry_t s5_entry;
  pass_out_t s6_out_r;
  logic s6_vb_slc_r;
  way_t s6_vb_way_r;
  wr_t s6_upd_r;
  logic s5_takes_entry;
  logic s5_takes_victim;
  db_line_t s5_entry_line;
  db_line_t s5_victim_line;
  logic s5_snp_valid;
  logic snpq_push;
  logic snpq_pop;
  logic snpq_ready;
  logic [SNP_W-1:0] snpq_data;
  pass_out_t s6_out;
  logic [PLRU_W-1:0] sfp_tree;
  logic [PLRU_W-1:0] slcp_tree;
  logic [PLRU_W-1:0] s5_sfp_tree;
  logic unused_victim_valid;
  way_t unused_victim;
  logic s5_acts;
  logic s5_takes_slc;
  db_line_t s5_slc_line;
  logic s5_own_wr;
  logic s5_slc_wr;
  logic s5_slc_way_valid;
  slc_tag_entry_t s5_slc_replaced;
  logic s5_slc_touch;
  logic [PLRU_W-1:0] s5_slcp_tree;
  logic unused_slc_victim_valid;
  way_t unused_slc_victim;
  slc_dcmd_t [1:0] s5_cmd;
  slc_dcmd_t [DQ_DEPTH-1:0] dq_r;
  logic [$clog2(DQ_DEPTH)-1:0] dq_rd_r;
  logic [$clog2(DQ_DEPTH)-1:0] dq_wr_r;
  logic [DQ_COUNT_W-1:0] dq_count_r;
  logic dq_bypass;
  logic dq_pop;
  logic [1:0] dq_push_count;
  slc_dcmd_t [1:0] dq_push;
  logic s5_takes_operand;
  db_line_t s5_operand_line;
  logic s5_alu_valid;
  logic alu_hold_valid_r;
  logic [2:0] ce_due;
  logic [2:0] ce_left_r;
  alu_cmd_t alu_hold_r;

  // Fields that the earlier stages use
  logic unused_fields;
  assign unused_fields = ^{i_s5.arrays, i_s5.may_write, i_s5.stash_write, i_s5.stash_once, i_s5.vb, i_s5.m};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_act_r <= '0;
      s5_upd_r <= '0;
    end else begin
      s5_act_r <= i_s4_valid ? i_act : '0;
      s5_upd_r <= i_s4_valid ? i_upd : '0;
    end
  end

  // S5 dispatch

  // Turn the commands and the SLC row update into the allocation that S4 chose: the
  // line's own WRITE, and for a dirty victim a VICTIM ahead of it
  always_comb begin
    s5_act = s5_act_r;
    s5_upd = s5_upd_r;

    // Apply the outcome's late bits: the lack counts only for a replay, and the SF way
    // only if the pass touches a way
    s5_act.out.lack = s5_act_r.out.replay ? s5_act_r.out.lack : '0;
    s5_act.taken.sf_lock = s5_upd_r.sfp_touch;
    s5_upd.sf_ways = s5_upd_r.sfp_touch ? s5_upd_r.sf_ways : '0;

    if (s5_act_r.slc_alloc) begin
      s5_act.cmd_count = 2'd1 + 2'(s5_act_r.alloc_dirty);
      for (int c = 0; c < 2; c++) begin
        s5_act.cmd[c].way = s5_act_r.alloc_way;
      end
      s5_act.cmd[0].op = s5_act_r.alloc_dirty ? SLC_DCMD_VICTIM : SLC_DCMD_WRITE;
      s5_act.cmd[0].trk_valid = i_s5.trk && !s5_act_r.alloc_dirty;
      s5_act.cmd[0].addr = s5_act_r.alloc_dirty ? s5_act_r.alloc_addr : i_s5.pass.addr;
      s5_act.cmd[0].poison = s5_act_r.alloc_dirty ? s5_act_r.alloc_poison : '0;
      s5_act.cmd[1].op = SLC_DCMD_WRITE;
      s5_act.cmd[1].trk_valid = i_s5.trk;
      s5_act.taken.line_handed = 1'b0;
      s5_act.taken.exp_slc = 1'b1;
      s5_act.taken.slc_lock = 1'b1;
      s5_act.taken.slc_way = s5_act_r.alloc_way;
      s5_upd.slcp_touch = 1'b1;
      s5_upd.slcp_way = s5_act_r.alloc_way;
      s5_upd.slc_way_valid = 1'b1;
      s5_upd.slc_way = s5_act_r.alloc_way;
      s5_upd.slc_entry = s5_upd_r.slc_alloc_entry;
    end
  end

  // Fields that no allocation changes are read from the registers
  logic unused_resolved;
  assign unused_resolved = ^{s5_act, s5_upd};

  // Act on a tracker pass only if it goes; victim and maintenance passes always act
  assign s5_acts = i_s5_valid && (s5_act_r.go || !i_s5.trk);
  assign s5_takes_entry = i_s5_valid && s5_act_r.go && s5_act_r.take_entry;
  assign s5_takes_victim = i_s5_valid && s5_act_r.go && s5_act_r.take_victim;
  assign s5_takes_slc = s5_acts && s5_act_r.take_slc_line;
  assign s5_takes_operand = i_s5_valid && s5_act_r.go && s5_act_r.take_operand;
  assign o_s5_take_count = 2'(s5_takes_entry) + 2'(s5_takes_victim) + 2'(s5_takes_slc) +
      2'(s5_takes_operand);
  assign o_s5_vb_alloc = s5_takes_victim;
  assign s5_own_wr = s5_acts && s5_act_r.mem_wr;
  assign s5_slc_wr = s5_acts && s5_act_r.slc_wr_mem;
  assign o_s5_mem_rd = i_s5_valid && s5_act_r.go && s5_act_r.mem_rd;
  assign o_s5_mem_wr = s5_own_wr || s5_slc_wr;

  // Hand out the lines taken in order: the entry's, the SF victim's, the SLC victim's
  assign s5_entry_line = i_s5.pass.has_line ? i_s5.pass.line : i_db_take_line[0];
  assign s5_victim_line = s5_takes_entry ? i_db_take_line[1] : i_db_take_line[0];
  assign s5_slc_line = (s5_takes_entry || s5_takes_victim) ? i_db_take_line[1] : i_db_take_line[0];
  assign s5_operand_line = s5_takes_entry ? i_db_take_line[1] : i_db_take_line[0];

  // The SLC victim's line has no owner, because no inbound data is routed to it and
  // the entry's own link must stay on the entry's line
  assign o_db_take_valid[0] = s5_takes_entry || s5_takes_victim || s5_takes_slc;
  assign o_db_take_valid[1] = o_s5_take_count == 2'd2;

  always_comb begin
    if (s5_takes_entry) begin
      o_db_take_owner[0] = owner_t'(i_s5.pass.trk);
      o_db_take_addr[0]  = i_s5.pass.addr;
    end else if (s5_takes_victim) begin
      o_db_take_owner[0] = i_vb_alloc_owner;
      o_db_take_addr[0]  = s5_act_r.victim.addr;
    end else begin
      o_db_take_owner[0] = OWNER_NONE;
      o_db_take_addr[0]  = s5_act_r.slc_wb_addr;
    end
    if (s5_takes_entry && s5_takes_victim) begin
      o_db_take_owner[1] = i_vb_alloc_owner;
      o_db_take_addr[1]  = s5_act_r.victim.addr;
    end else if (s5_takes_operand) begin
      o_db_take_owner[1] = owner_t'(i_s5.pass.trk);
      o_db_take_addr[1]  = i_s5.pass.addr;
    end else begin
      o_db_take_owner[1] = OWNER_NONE;
      o_db_take_addr[1]  = s5_act_r.slc_wb_addr;
    end
  end

  // The atomic's first pass always takes its own line as well, so the operand is line 1
  assign o_db_take_operand = s5_takes_operand;

  // Move the SF victim into the victim buffer
  assign o_vb_alloc_valid  = s5_takes_victim;
  always_comb begin
    o_vb_alloc = s5_act_r.victim;
    o_vb_alloc.line = s5_victim_line;
  end

  // Send the memory command. An SLC victim's write waits in memif for its VICTIM data.
  assign o_mem_valid = o_s5_mem_rd || o_s5_mem_wr;
  assign o_mem.write = !o_s5_mem_rd;
  assign o_mem.full = s5_slc_wr || s5_act_r.mem_full;
  assign o_mem.data_pending = s5_slc_wr;
  assign o_mem.trk = i_s5.pass.trk;
  assign o_mem.addr = s5_slc_wr ? s5_act_r.slc_wb_addr : i_s5.pass.addr;
  assign o_mem.line = s5_slc_wr ? s5_slc_line : s5_entry_line;
  assign o_mem.direct = s5_act_r.mem_direct && !s5_slc_wr;
  assign o_mem.return_nid = i_s5.pass.src_id;
  assign o_mem.return_txn_id = i_s5.pass.txn_id;

  // Send the monitor operation; the monitor takes one every cycle
  assign o_monitor_valid = i_s5_valid && s5_act_r.go && s5_act_r.monitor_valid;
  assign o_monitor = s5_act_r.monitor;

  // Send the atomic compute. A command the data buffer cannot take now waits in the
  // hold register, and S4 sends no other until it has left.
  assign s5_alu_valid = i_s5_valid && s5_act_r.go && s5_act_r.alu_valid;
  assign o_alu_cmd_valid = alu_hold_valid_r || s5_alu_valid;
  assign o_alu_cmd = alu_hold_valid_r ? alu_hold_r : s5_act_r.alu;
  assign o_alu_room = !alu_hold_valid_r && !(i_s5_valid && s5_act_r.alu_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_hold_valid_r <= 1'b0;
    end else if (alu_hold_valid_r) begin
      alu_hold_valid_r <= !i_alu_cmd_ready;
    end else begin
      alu_hold_valid_r <= s5_alu_valid && !i_alu_cmd_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!alu_hold_valid_r && s5_alu_valid) begin
      alu_hold_r <= s5_act_r.alu;
    end
  end

  // Mark the line of a partial memory write in a fenced set, so that the data buffer
  // poisons the granules that the write does not cover whole
  assign o_db_fence_valid = s5_own_wr && s5_act_r.mem_fenced;
  assign o_db_fence_line  = s5_entry_line;

  // Queue the SLC data commands, straight through when the queue is empty. A VICTIM
  // reads into the SLC victim's line, every other command uses the entry's line.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      s5_cmd[c] = s5_act.cmd[c];
      s5_cmd[c].line = (s5_act.cmd[c].op == SLC_DCMD_VICTIM) ? s5_slc_line : s5_entry_line;
    end
  end

  assign o_s5_cmd_count = s5_acts ? s5_act.cmd_count : '0;
  assign o_dq_count = dq_count_r;
  assign dq_bypass = (dq_count_r == '0) && i_slc_dcmd_ready && (o_s5_cmd_count != '0);
  assign dq_pop = (dq_count_r != '0) && i_slc_dcmd_ready;
  assign o_slc_dcmd_valid = dq_pop || dq_bypass;
  assign o_slc_dcmd = dq_pop ? dq_r[dq_rd_r] : s5_cmd[0];

  always_comb begin
    dq_push = s5_cmd;
    dq_push_count = o_s5_cmd_count;
    if (dq_bypass) begin
      dq_push[0] = s5_cmd[1];
      dq_push_count = o_s5_cmd_count - 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dq_rd_r <= '0;
      dq_wr_r <= '0;
      dq_count_r <= '0;
    end else begin
      dq_rd_r <= dq_rd_r + $bits(dq_rd_r)'(dq_pop);
      dq_wr_r <= dq_wr_r + $bits(dq_wr_r)'(dq_push_count);
      dq_count_r <= dq_count_r + DQ_COUNT_W'(dq_push_count) - DQ_COUNT_W'(dq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (dq_push_count != '0) begin
      dq_r[dq_wr_r] <= dq_push[0];
    end
    if (dq_push_count == 2'd2) begin
      dq_r[dq_wr_r+1'b1] <= dq_push[1];
    end
  end

  // Send the snoop command, straight through when the queue is empty
  assign s5_snp_valid = i_s5_valid && s5_act_r.go && s5_act_r.snp_valid;
  assign snpq_push = s5_snp_valid && (o_snpq_valid || !i_snp_ready);
  assign snpq_pop = o_snpq_valid && i_snp_ready;

  ehn_fifo #(
      .WIDTH(SNP_W),
      .DEPTH(SNPQ_DEPTH)
  ) u_snpq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(snpq_push),
      .o_push_ready(snpq_ready),
      .i_push_data (s5_act_r.snp),
      .o_pop_valid (o_snpq_valid),
      .i_pop_ready (snpq_pop),
      .o_pop_data  (snpq_data),
      .o_count     (o_snpq_count)
  );

  assign o_snp_valid = o_snpq_valid || s5_snp_valid;
  assign o_snp = o_snpq_valid ? snp_cmd_t'(snpq_data) : s5_act_r.snp;

  // Build the rows that S6 writes. The row changes when the new entry differs from
  // the way it replaces, which holds the current entry on a hit and an invalid entry
  // or another line on an allocation.
  assign s5_ways = s5_act_r.go ? s5_upd.sf_ways : '0;
  assign s5_touch = s5_act_r.go && s5_upd_r.sfp_touch;

  // Make the stash unit's last change to the SF entry, as S4 picked it
  always_comb begin
    unique case (s5_upd_r.sf_pick)
      ENTRY_ADDED:
      s5_entry = add_holder(
          s5_upd_r.sf_entry,
          s5_upd_r.sf_target_bit,
          SF_TAG_W'(i_s5.pass.addr[LINE_ADDR_W-1:SF_SET_W])
      );
      ENTRY_STASH: s5_entry = s5_upd_r.sf_stash_entry;
      default: s5_entry = s5_upd_r.sf_entry;
    endcase
  end

  always_comb begin
    s5_replaced = '0;
    for (int w = 0; w < WAYS; w++) begin
      s5_replaced = s5_replaced | (s5_upd_r.sf_row[w] & {SF_ENTRY_W{s5_ways[w]}});
    end
    s5_wr = '0;
    s5_wr.sf_wr = s5_upd_r.sf_fix || ((s5_ways != '0) && (s5_entry != s5_replaced));
    for (int w = 0; w < WAYS; w++) begin
      s5_wr.sf_row[w] = s5_ways[w] ? s5_entry : s5_upd_r.sf_row[w];
    end
    s5_wr.degrade = s5_upd_r.degrade;
    s5_wr.sfp_wr = s5_upd_r.sfp_fix || s5_touch;
    s5_wr.sfp_tree = s5_sfp_tree;
    s5_wr.sfp_double = s5_upd_r.sfp_double;
    s5_wr.slcp_double = s5_upd_r.slcp_double;
    s5_wr.plru_ce = s5_upd_r.plru_ce;

    // Write the SLC row only where the pass changed a way or a bit was corrected
    s5_slc_replaced = s5_upd_r.slc_row[s5_upd.slc_way];
    s5_wr.slc_row = s5_upd_r.slc_row;
    if (s5_slc_way_valid) begin
      s5_wr.slc_row[s5_upd.slc_way] = s5_upd.slc_entry;
    end
    s5_wr.slc_wr = s5_upd_r.slc_fix || (s5_slc_way_valid && (s5_upd.slc_entry != s5_slc_replaced));
    s5_wr.slcp_wr = s5_upd_r.slcp_wr || s5_slc_touch;
    s5_wr.slcp_tree = s5_slcp_tree;
  end

  assign s5_slc_way_valid = s5_acts && s5_upd.slc_way_valid;
  assign s5_slc_touch = s5_acts && s5_upd.slcp_touch;

  // Turn the SLC pLRU tree away from the way a hit or an allocation used
  ehn_tagpipe_plru u_slc_touch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_s5_valid),
      .i_tree        (s5_upd_r.slcp_tree),
      .i_cand        ('0),
      .o_victim_valid(unused_slc_victim_valid),
      .o_victim      (unused_slc_victim),
      .i_touch_valid (s5_slc_touch),
      .i_touch_way   (s5_upd.slcp_way),
      .o_tree        (s5_slcp_tree)
  );

  // Turn the SF pLRU tree away from the way the pass used
  ehn_tagpipe_plru u_sf_touch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_s5_valid),
      .i_tree        (s5_upd_r.sfp_tree),
      .i_cand        ('0),
      .o_victim_valid(unused_victim_valid),
      .o_victim      (unused_victim),
      .i_touch_valid (s5_touch),
      .i_touch_way   (s5_upd_r.sfp_way),
      .o_tree        (s5_sfp_tree)
  );

  // Record the lines taken for S6
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_out_r <= '0;
      s6_upd_r <= '0;
    end else begin
      s6_out_r <= s5_act_r.go ? s5_act.taken : s5_act.out;
      if (i_s5_valid && s5_act_r.go) begin
        s6_out_r.has_line <= (i_s5.pass.has_line || s5_takes_entry) && !s5_act_r.mem_wr;
        s6_out_r.line <= s5_entry_line;
        if (s5_takes_operand) begin
          s6_out_r.has_operand  <= 1'b1;
          s6_out_r.operand_line <= s5_operand_line;
        end
      end
      s6_upd_r <= i_s5_valid ? s5_wr : '0;
    end
  end

  // Note a victim pass whose data the SLC takes, so its entry waits for the WRITE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_vb_slc_r <= 1'b0;
    end else begin
      s6_vb_slc_r <= s5_acts && !i_s5.trk && !i_s5.maint && (s5_act.cmd_count != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    s6_vb_way_r <= s5_upd.slc_way;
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

  assign o_out_valid = i_s6_valid && i_s6_trk;
  assign o_out = s6_out;

  assign o_vb_done_valid = i_s6_valid && !i_s6_trk && !i_s6_maint;
  assign o_vb_done_idx = i_s6_vb;
  assign o_vb_done_slc = s6_vb_slc_r;
  assign o_vb_done_way = s6_vb_way_r;

  assign o_sf_wr_valid = i_s6_valid && s6_upd_r.sf_wr;
  assign o_sf_wr_set = i_s6_addr[SF_SET_W-1:0];
  assign o_sf_wr_row = s6_upd_r.sf_row;
  assign o_sf_degrade_valid = i_s6_valid && s6_upd_r.degrade;
  assign o_sf_degrade_set = i_s6_addr[SF_SET_W-1:0];

  assign o_slc_wr_valid = i_s6_valid && s6_upd_r.slc_wr;
  always_comb begin
    o_slc_wr = '0;
    o_slc_wr.set[SLC_SET_W-1:0] = i_s6_addr[SLC_SET_W-1:0];
    o_slc_wr.row = s6_upd_r.slc_row;
  end

  // Write the pLRU entries, or the zero tree during the walk
  assign sfp_tree  = i_init_busy ? '0 : s6_upd_r.sfp_tree;
  assign slcp_tree = i_init_busy ? '0 : s6_upd_r.slcp_tree;

  ehn_secded_enc #(
      .DATA_W(PLRU_W)
  ) u_sfp_enc (
      .i_data (sfp_tree),
      .o_check(o_sfp_wdata[PLRU_ROW_W-1:PLRU_W])
  );

  assign o_sfp_wdata[PLRU_W-1:0] = sfp_tree;
  assign o_sfp_we = i_init_busy || (i_s6_valid && s6_upd_r.sfp_wr);
  assign o_sfp_waddr = i_init_busy ? i_init_sf_set : i_s6_addr[SF_SET_W-1:0];

  ehn_secded_enc #(
      .DATA_W(PLRU_W)
  ) u_slcp_enc (
      .i_data (slcp_tree),
      .o_check(o_slcp_wdata[PLRU_ROW_W-1:PLRU_W])
  );

  assign o_slcp_wdata[PLRU_W-1:0] = slcp_tree;
  assign o_slcp_we = i_init_slc_valid || (i_s6_valid && s6_upd_r.slcp_wr);
  assign o_slcp_waddr = i_init_busy ? i_init_slc_set : i_s6_addr[SLC_SET_W-1:0];

  // Report pLRU errors
  always_comb begin
    o_err_valid = i_s6_valid && (s6_upd_r.sfp_double || s6_upd_r.slcp_double);
    o_err.sev = ERR_SEV_UNCORR;
    o_err.addr = addr_t'({i_s6_addr, LINE_OFF_W'(0)});
    o_err.info = '0;
    o_err.info[31:28] = s6_upd_r.sfp_double ? INFO_SF_PLRU : INFO_SLC_PLRU;
    o_err.info[SF_SET_W-1:0] = s6_upd_r.sfp_double ? i_s6_addr[SF_SET_W-1:0] :
                                                     SF_SET_W'(i_s6_addr[SLC_SET_W-1:0]);
  end

  // Count corrected pLRU entries one a cycle. A pass that corrected both arrays leaves
  // one count for a later cycle.
  assign ce_due = (i_s6_valid ? 3'(s6_upd_r.plru_ce) : 3'd0) + ce_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_left_r <= '0;
    end else begin
      ce_left_r <= (ce_due != '0) ? ce_due - 3'd1 : 3'd0;
    end
  end

  always_comb begin
    o_ce = '0;
    o_ce[CE_PLRU] = (ce_due != '0);
  end

  // Assertions

`ifndef SYNTHESIS
  a_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_snp_valid && !i_snp_ready |=> o_snp_valid && $stable(
      o_snp
  ))
  else $error("snoop command dropped or changed before it was taken");

  a_snpq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snpq_push |-> snpq_ready)
  else $error("snoop queue overflow");

  a_db_take_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_db_take_valid[1] |-> o_db_take_valid[0]);

  a_out_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_valid |-> $onehot0(
      {o_out.vb_wait, o_out.replay}
  ))
  else $error("outcome both cancelled and replayed");

  a_replay_takes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_s5_valid && i_s5.trk && !s5_act_r.go |-> !s5_snp_valid && !o_mem_valid &&
                   !o_db_take_valid[0] && !o_vb_alloc_valid && o_s5_cmd_count == '0)
  else $error("pass that did not go took a resource");

  a_alu_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(alu_hold_valid_r && s5_alu_valid))
  else $error("atomic compute sent while another waits");

  a_alu_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_alu_cmd_valid && !i_alu_cmd_ready |=> o_alu_cmd_valid && $stable(
      o_alu_cmd
  ))
  else $error("atomic compute dropped or changed before it was taken");

  a_ce_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ce_left_r <= 3'd2)
  else $error("pLRU corrections left to count pile up");

  a_dq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(dq_count_r) + 32'(dq_push_count) - 32'(dq_pop) <= DQ_DEPTH)
  else $error("SLC command queue overflow");

  a_slc_cmd_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slc_dcmd_valid |-> i_slc_dcmd_ready)
  else $error("SLC data command sent while the SLC has no room");

  a_mem_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_s5_mem_rd && o_s5_mem_wr))
  else $error("memory read and write in one cycle");

  a_no_write_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_init_busy |-> !i_s6_valid && !i_s5_valid)
  else $error("pass in the pipe during the initialization walk");
`endif

endmodule
