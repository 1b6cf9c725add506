// Tag-pipe SLC decision table

module ehn_tagpipe_slcdec
  import ehn_pkg::*;
  import ehn_tagpipe_pkg::*;
#(
    parameter  int SLC_SETS  = SLC_SETS_FULL,
    localparam int SLC_SET_W = $clog2(SLC_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_victim,
    input logic i_maint,
    input slc_maint_t i_m,
    input pass_req_t i_pass,
    input look_t i_look,
    input prep_t i_prep,
    input logic i_mem_rd,
    input logic i_mem_wr,
    input logic i_mem_full,
    input logic [1:0] i_cmd_room,
    input logic i_then_result,
    input logic i_then_compdata,
    input logic i_then_comp,
    input resp_t i_resp,
    input flow_ctx_t i_ctx,
    output slc_dec_t o_dec
);

  flow_ctx_t ctx;
  logic first;
  logic hit;
  slc_tag_entry_t hit_entry;
  slc_tag_entry_t maint_entry;
  logic [SLC_TAG_W-1:0] tag;
  logic [SLC_TAG_W-1:0] maint_tag;
  logic data_valid;
  logic fill_now;
  logic may_alloc_read;
  logic may_alloc_dirty;
  logic cmo;
  logic copy_back;
  logic atomic;

  assign ctx = i_pass.ctx;
  assign first = i_prep.first;
  assign hit = i_look.slc_hit_any;
  assign hit_entry = i_look.slc_hit_entry;
  assign tag = SLC_TAG_W'(i_pass.addr[LINE_ADDR_W-1:SLC_SET_W]);
  assign maint_entry = i_look.slc_row[i_m.way];
  assign maint_tag = SLC_TAG_W'(i_m.addr[LINE_ADDR_W-1:SLC_SET_W]);

  // Fields the table does not read
  logic unused_fields;
  assign unused_fields = ^{i_m, i_pass, i_look, ctx, i_prep};

  // Classify the data of the pass
  assign data_valid = i_pass.wdata_valid && (i_pass.wdata.resp[1:0] != RESP_I[1:0]);
  assign copy_back = is_copy_back(i_pass.opcode);

  // The stash unit turns a stash request into a copy-back at most, so these classes of
  // the pass as it entered S4 still hold
  assign atomic = i_prep.atomic;
  assign cmo = i_prep.cmo;
  assign may_alloc_read = i_prep.may_alloc_read;
  assign may_alloc_dirty = i_prep.may_alloc_dirty;
  assign fill_now = i_prep.fill_now;

  // Change the decision where the SLC holds the line or may take it
  always_comb begin
    o_dec = '0;
    o_dec.mem_rd = i_mem_rd;
    o_dec.mem_wr = i_mem_wr;
    o_dec.then_result = i_then_result;
    o_dec.then_compdata = i_then_compdata;
    o_dec.ctx = i_ctx;
    o_dec.cmd_way = i_look.slc_hit_way;
    o_dec.row_way = i_look.slc_hit_way;
    o_dec.row_entry = hit_entry;
    o_dec.lock = hit;
    o_dec.lock_way = i_look.slc_hit_way;
    o_dec.alloc_entry = '0;
    o_dec.alloc_entry.valid = 1'b1;
    o_dec.alloc_entry.tag = tag;

    if (i_maint) begin
      o_dec.lock = 1'b0;
      o_dec.cmd_way = i_m.way;
      o_dec.row_way = i_m.way;
      o_dec.row_entry = maint_entry;
      if (i_m.kind inside {MAINT_POISON, MAINT_POISON_SET}) begin
        // Change poison bits only while the way still holds the line
        if (maint_entry.valid && maint_entry.tag == maint_tag) begin
          o_dec.row_valid = 1'b1;
          o_dec.row_entry.poison = (i_m.kind == MAINT_POISON_SET) ? i_m.bad :
                                                                   maint_entry.poison | i_m.bad;
        end
      end else if (i_m.kind == MAINT_SCRUB) begin
        o_dec.cmd_valid = maint_entry.valid && !i_look.slc_lock[i_m.way];
        o_dec.cmd_op = SLC_DCMD_SCRUB;

        // Drop the copy of a contained line, dirty or not, with no write-back
      end else if (i_m.kind == MAINT_CONTAIN) begin
        o_dec.row_valid = hit;
        o_dec.row_way   = i_look.slc_hit_way;
        o_dec.row_entry = '0;
      end

    end else if (i_victim) begin
      o_dec.mem_rd = 1'b0;
      o_dec.mem_wr = 1'b1;
      o_dec.then_result = 1'b0;
      o_dec.then_compdata = 1'b0;

      // Update a hit with back-invalidation data. With no room for the WRITE the data
      // goes to memory instead, and the older SLC copy is dropped. Partial data merges
      // into the line, and the issue stage keeps room for its WRITE.
      if (hit) begin
        o_dec.row_valid = 1'b1;
        if (i_cmd_room != '0) begin
          o_dec.mem_wr = 1'b0;
          o_dec.cmd_valid = 1'b1;
          o_dec.cmd_op = SLC_DCMD_WRITE;
          o_dec.touch = 1'b1;
          o_dec.row_entry.dirty = 1'b1;
          if (!i_pass.snp.data_ptl) o_dec.row_entry.poison = '0;
        end else begin
          o_dec.row_entry = '0;
        end

        // Allocate a miss under the group of the cache that returned the data. Partial
        // data is never allocated and goes to memory under its byte enables.
      end else begin
        o_dec.alloc_want = may_alloc_dirty && !i_pass.snp.data_ptl;
        o_dec.alloc_entry.dirty = 1'b1;
      end

    end else if (i_valid) begin

      // Serve memory reads from a hit; a read sent with the snoops waits for them instead,
      // except an atomic's, whose snoops find no dirty copy when it reads at once
      if (i_mem_rd && hit) begin
        o_dec.mem_rd = 1'b0;
        if (i_then_result && !atomic) begin
          o_dec.ctx.mem_rd = 1'b0;
        end else begin
          o_dec.cmd_valid = 1'b1;
          o_dec.cmd_op = SLC_DCMD_READ;
          o_dec.exp_slc = 1'b1;
          o_dec.touch = 1'b1;

          // Drop a line that leaves with PassDirty after the read. The way stays locked
          // until the read has filled the data-buffer line.
          if (i_then_compdata && i_resp[2]) begin
            o_dec.row_valid = 1'b1;
            o_dec.row_entry = '0;
          end
        end

        // Fill a miss in a result pass once memory has returned the data
      end else if (i_mem_rd && i_then_compdata && may_alloc_read) begin
        o_dec.then_compdata = 1'b0;
        o_dec.then_result = 1'b1;
        o_dec.ctx.fill = 1'b1;
        o_dec.ctx.fill_state = i_resp[1:0];
      end else if (fill_now && !hit) begin
        o_dec.alloc_want = may_alloc_read;

        // Dirty data passed on to a requester leaves the SLC copy stale
      end else if (i_then_compdata && i_resp[2] && hit) begin
        o_dec.row_valid = 1'b1;
        o_dec.row_entry = '0;

        // Maintenance: memory takes snoop data, or the dirty SLC copy through a VICTIM
      end else if (cmo && i_then_comp) begin
        o_dec.row_valid = hit;
        o_dec.row_entry = '0;
        if (i_prep.clean_shared && !i_mem_wr) begin
          o_dec.row_valid = hit && hit_entry.dirty;
          o_dec.row_entry = hit_entry;
          o_dec.row_entry.dirty = 1'b0;
        end
        if (hit && hit_entry.dirty && !i_mem_wr && !i_prep.make_invalid) begin
          o_dec.write_back = 1'b1;
          o_dec.cmd_valid = 1'b1;
          o_dec.cmd_op = SLC_DCMD_VICTIM;
        end

        // Update a hit with data the slice takes, or allocate it
      end else if (i_mem_wr) begin
        if (hit) begin
          o_dec.mem_wr = 1'b0;
          o_dec.cmd_valid = 1'b1;
          o_dec.cmd_op = SLC_DCMD_WRITE;
          o_dec.exp_slc = 1'b1;
          o_dec.touch = 1'b1;
          o_dec.row_valid = 1'b1;
          o_dec.row_entry.dirty = 1'b1;
          if (i_mem_full) o_dec.row_entry.poison = '0;
        end else begin
          o_dec.alloc_want = i_mem_full && !atomic &&
              (is_write_unique(i_pass.opcode) ? may_alloc_read : may_alloc_dirty);
          o_dec.alloc_entry.dirty = 1'b1;
        end

        // Keep clean WriteEvictFull data that the SLC does not hold
      end else if (copy_back && !first && data_valid && ctx.listed && !hit) begin
        o_dec.alloc_want = (i_pass.opcode == REQ_WRITE_EVICT_FULL) && may_alloc_dirty;
      end

      // Memory may hold a stale copy of a line lost with a tag, so its data is not trusted
      o_dec.poisoned = i_look.fenced && o_dec.then_compdata && (o_dec.mem_rd || fill_now);
      o_dec.alu_poisoned = atomic && i_look.fenced && !hit && !i_prep.snp_data;
    end
  end

  // Assertions

`ifndef SYNTHESIS
  a_alloc_on_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dec.alloc_want |-> !hit && (i_valid || i_victim))
  else $error("allocation asked for a line the SLC holds");

  a_read_from_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_dec.cmd_valid && o_dec.cmd_op == SLC_DCMD_READ |-> !o_dec.mem_rd)
  else $error("line read from both the SLC and memory");

  a_fill_waits_for_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_dec.ctx.fill && !i_pass.ctx.fill |-> o_dec.mem_rd && o_dec.then_result)
  else $error("fill asked for without a memory read");

  a_pass_dirty_drops_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !i_maint && !i_victim && hit && o_dec.then_compdata && i_resp[2] |->
                   o_dec.row_valid && !o_dec.row_entry.valid)
  else $error("SLC copy kept valid beside a PassDirty grant");

  a_partial_victim_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_victim && i_pass.snp.data_ptl && hit |-> i_cmd_room != '0)
  else $error("partial back-invalidation data found no room to merge into the SLC line");

  a_no_write_and_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_dec.cmd_valid && o_dec.cmd_op == SLC_DCMD_WRITE |-> !o_dec.mem_wr)
  else $error("hit updated and memory written by one pass");
`endif

endmodule
