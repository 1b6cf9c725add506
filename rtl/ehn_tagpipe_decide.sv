// Tag-pipe decision table

module ehn_tagpipe_decide
  import ehn_pkg::*;
  import ehn_tagpipe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_first,
    input logic i_blind,
    input op_hot_t i_op,
    input pass_req_t i_pass,
    input logic i_hit,
    input sf_entry_t i_entry,
    input logic i_untrusted,
    input logic [SF_TAG_W-1:0] i_tag,
    input rnf_vec_t i_req_bit,
    input logic i_others_any,
    input logic i_owner_other,
    input rnf_vec_t i_owner_vec,
    input rnf_vec_t i_sd_vec,
    input rnf_vec_t i_data_vec,
    input logic i_dct_ok,
    input logic i_snoop_owner,
    input logic i_snoop_holders,
    input logic i_fwd_ok,
    input logic i_dmt_ok,
    input logic i_dwt_ok,
    input logic i_slc_hit,
    input logic i_slc_alloc,
    output logic o_need_line,
    output logic o_need_operand,
    output logic o_snp_valid,
    output snp_op_e o_snp_op,
    output rnf_vec_t o_snp_targets,
    output logic o_snp_ret_valid,
    output logic o_snp_ret_all,
    output rnf_idx_t o_snp_ret_rn,
    output logic o_mem_rd,
    output logic o_mem_wr,
    output logic o_mem_full,
    output logic o_entry_wr,
    output sf_entry_t o_entry,
    output logic o_entry_valid,
    output logic o_exp_snoop,
    output logic o_exp_mem,
    output logic o_exp_wdata,
    output logic o_send_dbid,
    output rsp_op_e o_dbid_op,
    output logic o_then_result,
    output logic o_then_compdata,
    output logic o_then_comp,
    output resp_t o_resp,
    output resp_err_e o_resp_err,
    output flow_ctx_t o_ctx,
    output logic o_direct,
    output logic o_dmt,
    output logic o_dwt,
    output logic o_exp_monitor,
    output logic o_exp_alu,
    output logic o_monitor_valid,
    output monitor_op_e o_monitor_op,
    output logic o_alu_valid
);

  flow_ctx_t ctx;
  decide_facts_t fact;
  sf_entry_t current;
  sf_entry_t next_entry;
  logic next_valid;
  logic fwd_valid;
  rnf_vec_t req_bit;
  rnf_vec_t owner_bit;
  rnf_vec_t all_others;
  logic read_op;
  logic completed_now;
  logic ctx_cleared;
  logic decided_completed;

  // Fields of the pass that the table does not read
  logic unused_pass;
  assign unused_pass = ^{i_pass, i_op, i_clk, i_rst_n, i_valid, decided_completed};

  ehn_tagpipe_decide_line u_line (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_first      (i_first),
      .i_blind      (i_blind),
      .i_op         (i_op),
      .i_pass       (i_pass),
      .i_hit        (i_hit),
      .i_entry      (i_entry),
      .i_untrusted  (i_untrusted),
      .i_tag        (i_tag),
      .i_req_bit    (i_req_bit),
      .i_others_any (i_others_any),
      .i_owner_other(i_owner_other),
      .i_owner_vec  (i_owner_vec),
      .i_sd_vec     (i_sd_vec),
      .i_data_vec   (i_data_vec),
      .i_dct_ok     (i_dct_ok),
      .i_snoop_owner(i_snoop_owner),
      .i_snoop_holders(i_snoop_holders),
      .i_fwd_ok     (i_fwd_ok),
      .i_dwt_ok     (i_dwt_ok),
      .i_slc_hit    (i_slc_hit),
      .i_slc_alloc  (i_slc_alloc),
      .o_facts      (fact),
      .o_fwd_valid  (fwd_valid)
  );

  assign ctx = i_pass.ctx;
  assign current = i_entry;
  assign req_bit = i_req_bit;
  assign owner_bit = i_owner_vec;
  assign all_others = ~req_bit;
  assign read_op = i_op[REQ_READ_NO_SNP] || i_op[REQ_READ_ONCE] || i_op[REQ_READ_CLEAN] ||
      i_op[REQ_READ_SHARED] || i_op[REQ_READ_NOT_SHARED_DIRTY] || i_op[REQ_READ_UNIQUE];

  // Work out the context's completed flag from the branch conditions alone. Only the
  // completion branch sets it, and only request passes and a failed exclusive clear the
  // context, which keeps the stash unit's test of the flag off the table.
  always_comb begin
    completed_now = !ctx.fill && !fact.excl_ask && fact.complete_now;
    if (ctx.fill || fact.excl_ask || fact.complete_now) begin
      ctx_cleared = 1'b0;
    end else if (fact.excl_fail) begin
      ctx_cleared = !i_op[REQ_CLEAN_UNIQUE];
    end else begin
      ctx_cleared = fact.first && (
          ((i_op[REQ_READ_NO_SNP] || i_op[REQ_READ_ONCE] || i_op[REQ_READ_CLEAN] ||
            i_op[REQ_READ_SHARED] || i_op[REQ_READ_NOT_SHARED_DIRTY] ||
            i_op[REQ_CLEAN_SHARED]) && fact.snoop_owner) ||
          ((i_op[REQ_READ_UNIQUE] || i_op[REQ_CLEAN_UNIQUE] || i_op[REQ_MAKE_UNIQUE] ||
            i_op[REQ_CLEAN_INVALID] || i_op[REQ_MAKE_INVALID]) && fact.snoop_holders) ||
          ((i_op[REQ_WRITE_UNIQUE_FULL] || i_op[REQ_WRITE_UNIQUE_PTL] ||
            i_op[REQ_WRITE_NO_SNP_FULL] || i_op[REQ_WRITE_NO_SNP_PTL]) &&
           (!fact.dwt || fact.snoop_holders)) ||
          i_op[REQ_WRITE_BACK_FULL] || i_op[REQ_WRITE_BACK_PTL] || i_op[REQ_WRITE_CLEAN_FULL] ||
          i_op[REQ_WRITE_EVICT_FULL] || i_op[REQ_ATOMIC_STORE] || i_op[REQ_ATOMIC_LOAD] ||
          i_op[REQ_ATOMIC_SWAP] || i_op[REQ_ATOMIC_COMPARE]);
    end
  end

  // Decide
  always_comb begin
    o_need_line = 1'b0;
    o_snp_valid = 1'b0;
    o_snp_op = SNP_NOP;
    o_snp_targets = '0;
    o_snp_ret_valid = 1'b0;
    o_snp_ret_all = 1'b0;
    o_snp_ret_rn = current.owner;
    o_mem_rd = 1'b0;
    o_mem_wr = 1'b0;
    o_mem_full = 1'b1;
    o_exp_snoop = 1'b0;
    o_exp_mem = 1'b0;
    o_exp_wdata = 1'b0;
    o_send_dbid = 1'b0;
    o_dbid_op = RSP_COMP_DBID_RESP;
    o_then_result = 1'b0;
    o_then_compdata = 1'b0;
    o_then_comp = 1'b0;
    o_resp = RESP_I;
    o_resp_err = (!fact.first && (i_pass.snp_valid || ctx.completed)) ? i_pass.snp.resp_err :
        RESP_ERR_OK;
    o_ctx = ctx;
    o_need_operand = 1'b0;
    o_direct = 1'b0;
    o_dwt = 1'b0;
    o_exp_monitor = 1'b0;
    o_exp_alu = 1'b0;
    o_monitor_valid = 1'b0;
    o_monitor_op = MONITOR_CLEAR;
    o_alu_valid = 1'b0;
    next_entry = current;
    next_valid = (current.state != SF_INVALID);

    // Send the memory data that a fill pass has just written to the SLC
    if (ctx.fill) begin
      o_need_line = 1'b1;
      o_then_compdata = 1'b1;
      o_resp = {1'b0, ctx.fill_state};

      // Ask the monitor first; the request pass comes again with its answer
    end else if (fact.excl_ask) begin
      o_exp_monitor = 1'b1;
      o_monitor_valid = 1'b1;
      o_monitor_op = MONITOR_EXCL_STORE;

      // Complete partial snoop data; the result pass comes again once the line is whole
    end else if (fact.complete_now) begin
      o_need_line = 1'b1;
      o_then_result = 1'b1;
      o_ctx.completed = 1'b1;
      o_ctx.mem_rd = !fact.write_home;
      if (fact.write_home) begin
        o_mem_wr   = 1'b1;
        o_mem_full = 1'b0;
      end else begin
        o_mem_rd  = 1'b1;
        o_exp_mem = 1'b1;
      end

      // A failed exclusive store snoops nothing and changes nothing
    end else if (fact.excl_fail) begin
      if (i_op[REQ_CLEAN_UNIQUE]) begin
        o_then_comp = 1'b1;
        o_resp = RESP_SC;
      end else begin
        o_need_line = 1'b1;
        o_send_dbid = 1'b1;
        o_exp_wdata = 1'b1;
        o_then_result = 1'b1;
        o_ctx = '0;
        o_ctx.phase = CTX_WDATA;
        o_ctx.drop = 1'b1;
      end
    end else begin
      unique case (1'b1)

        // Reads that leave no copy
        i_op[REQ_READ_NO_SNP], i_op[REQ_READ_ONCE]: begin
          o_need_line = 1'b1;
          if (fact.first) begin
            if (fact.snoop_owner) begin
              o_snp_valid = 1'b1;
              o_snp_op = fact.fwd_ok ? SNP_ONCE_FWD : SNP_ONCE;
              o_direct = fact.fwd_ok;
              o_snp_targets = fact.owner_targets;
              o_snp_ret_valid = 1'b1;
              o_snp_ret_all = fact.blind;
              o_exp_snoop = 1'b1;
              o_then_result = 1'b1;
              o_ctx = '0;
              o_ctx.phase = CTX_SNOOP;
              o_ctx.snp_all = fact.blind;
              o_ctx.untrusted = fact.blind;
            end else begin
              o_mem_rd = 1'b1;
              o_exp_mem = 1'b1;
              o_then_compdata = 1'b1;
              if (fact.listed) begin
                next_entry = shape(fact.others, i_owner_other, current.owner, i_owner_vec, i_tag);
                next_valid = (fact.others != '0);
              end
            end
          end else begin
            next_entry = fact.blind ? fact.rebuilt :
                shape(fact.after, fact.has_owner, current.owner, i_owner_vec, i_tag);
            next_valid = (fact.after != '0);
            o_then_compdata = 1'b1;
            if (!fact.line_data) begin
              o_mem_rd  = 1'b1;
              o_exp_mem = 1'b1;
            end
          end
        end

        // Reads that may leave a shared copy
        i_op[REQ_READ_CLEAN], i_op[REQ_READ_SHARED], i_op[REQ_READ_NOT_SHARED_DIRTY]: begin
          o_need_line = 1'b1;
          if (fact.first) begin
            if (fact.snoop_owner) begin
              o_snp_valid = 1'b1;
              // An unknown entry may be owned-shared, where only SnpClean keeps the sharers coherent
              if (fact.blind || current.state == SF_OWNED || i_op[REQ_READ_CLEAN]) begin
                o_snp_op = fact.fwd_ok ? SNP_CLEAN_FWD : SNP_CLEAN;
              end else if (i_op[REQ_READ_SHARED]) begin
                o_snp_op = fact.fwd_ok ? SNP_SHARED_FWD : SNP_SHARED;
              end else begin
                o_snp_op = fact.fwd_ok ? SNP_NOT_SHARED_DIRTY_FWD : SNP_NOT_SHARED_DIRTY;
              end
              o_direct = fact.fwd_ok;
              o_snp_targets = fact.owner_targets;
              o_snp_ret_valid = 1'b1;
              o_snp_ret_all = fact.blind;
              o_exp_snoop = 1'b1;
              o_then_result = 1'b1;
              o_ctx = '0;
              o_ctx.phase = CTX_SNOOP;
              o_ctx.snp_all = fact.blind;
              o_ctx.untrusted = fact.blind;
            end else begin
              o_mem_rd = 1'b1;
              o_exp_mem = 1'b1;
              o_then_compdata = 1'b1;
              if (i_others_any) begin
                o_resp = RESP_SC;
                next_entry = shape(current.presence | req_bit, 1'b0, '0, '0, i_tag);
                next_valid = ((current.presence | req_bit) != '0);
              end else begin
                o_resp = RESP_UC;
                if (i_pass.is_rnf) begin
                  next_entry = fact.sole;
                  next_valid = 1'b1;
                end
              end
            end
          end else begin
            o_then_compdata = 1'b1;
            if (fact.data_dirty && !fact.clean_read) begin
              // Grant UD_PD even when the set degraded after the owner's snoop, because an owner
              // passes dirty data only as the sole holder
              o_resp = RESP_UD_PD;
              next_entry =
                  shape(fact.after | req_bit, 1'b1, i_pass.rn[RNF_IDX_W-1:0], req_bit, i_tag);
              next_valid = ((fact.after | req_bit) != '0);
              if (!fact.line_data) begin
                o_mem_rd  = 1'b1;
                o_exp_mem = 1'b1;
              end
            end else begin
              if (!fact.line_data) begin
                o_mem_rd  = 1'b1;
                o_exp_mem = 1'b1;
              end
              if (i_pass.snp.sd_kept && fact.after[i_pass.snp.sd_owner]) begin
                o_resp = RESP_SC;
                next_entry =
                    shape(fact.after | req_bit, 1'b1, i_pass.snp.sd_owner, i_sd_vec, i_tag);
                next_valid = ((fact.after | req_bit) != '0);
              end else if (fact.alone && (fact.data_invalid || !i_pass.snp.got_data)) begin
                o_resp = RESP_UC;
                next_entry = fact.sole;
                next_valid = i_pass.is_rnf;
              end else begin
                o_resp = RESP_SC;
                next_entry = shape(fact.after | req_bit, 1'b0, '0, '0, i_tag);
                next_valid = ((fact.after | req_bit) != '0);
              end
            end
          end
        end

        // Read for a unique copy; memory is read with the snoop only when the sharers are known
        i_op[REQ_READ_UNIQUE]: begin
          o_need_line = 1'b1;
          if (fact.first) begin
            if (fact.snoop_holders) begin
              // Forward only when the owner is the one other holder
              o_snp_valid = 1'b1;
              o_direct = fact.fwd_ok && i_owner_other && (fact.others == owner_bit);
              o_snp_op = o_direct ? SNP_UNIQUE_FWD : SNP_UNIQUE;
              o_snp_targets = fact.holder_targets;
              o_snp_ret_valid = fact.snoop_owner;
              o_snp_ret_all = fact.blind;
              o_exp_snoop = 1'b1;
              o_then_result = 1'b1;
              o_mem_rd = !fact.snoop_owner;
              o_exp_mem = !fact.snoop_owner;
              o_ctx = '0;
              o_ctx.phase = CTX_SNOOP;
              o_ctx.snp_all = 1'b1;
              o_ctx.mem_rd = !fact.snoop_owner;
              o_ctx.untrusted = fact.blind;
            end else begin
              o_mem_rd = 1'b1;
              o_exp_mem = 1'b1;
              o_then_compdata = 1'b1;
              o_resp = RESP_UC;
              if (i_pass.is_rnf) begin
                next_entry = fact.sole;
                next_valid = 1'b1;
              end
            end
          end else begin
            o_then_compdata = 1'b1;
            o_resp = fact.data_dirty ? RESP_UD_PD : RESP_UC;
            next_entry =
                shape(req_bit | i_pass.snp.kept, 1'b1, i_pass.rn[RNF_IDX_W-1:0], req_bit, i_tag);
            next_valid = ((req_bit | i_pass.snp.kept) != '0);
            if (!ctx.mem_rd && !fact.line_data) begin
              o_mem_rd  = 1'b1;
              o_exp_mem = 1'b1;
            end
          end
        end

        // Upgrades and invalidations: the other holders are snooped first
        i_op[REQ_CLEAN_UNIQUE], i_op[REQ_MAKE_UNIQUE], i_op[REQ_CLEAN_INVALID],
            i_op[REQ_MAKE_INVALID]: begin
          if (fact.first && fact.snoop_holders) begin
            o_need_line = fact.cleaning;
            o_snp_valid = 1'b1;
            o_snp_op = fact.cleaning ? SNP_CLEAN_INVALID : SNP_MAKE_INVALID;
            o_snp_targets = fact.holder_targets;
            o_exp_snoop = 1'b1;
            o_then_result = 1'b1;
            o_ctx = '0;
            o_ctx.phase = CTX_SNOOP;
            o_ctx.snp_all = 1'b1;
            o_ctx.untrusted = fact.blind;
          end else begin
            o_then_comp = 1'b1;
            o_mem_wr = fact.data_dirty && fact.line_data && fact.cleaning;
            if (!fact.upgrade) begin
              next_entry = fact.first ? '0 : shape(i_pass.snp.kept, 1'b0, '0, '0, i_tag);
              next_valid = !fact.first && (i_pass.snp.kept != '0);
            end else begin
              o_resp = RESP_UC;
              if (i_pass.is_rnf) begin
                next_entry = shape(
                  req_bit | (fact.first ? '0 : i_pass.snp.kept),
                  1'b1,
                  i_pass.rn[RNF_IDX_W-1:0],
                  req_bit,
                  i_tag
                );
                next_valid = ((req_bit | (fact.first ? '0 : i_pass.snp.kept)) != '0);
              end
            end
          end
        end

        // Silent drop made visible
        i_op[REQ_EVICT]: begin
          o_then_comp = 1'b1;
          next_entry  = shape(fact.others, i_owner_other, current.owner, i_owner_vec, i_tag);
          next_valid = (fact.others != '0);
        end

        // Copy-backs; without a trusted entry the data flit's own state decides
        i_op[REQ_WRITE_BACK_FULL], i_op[REQ_WRITE_BACK_PTL], i_op[REQ_WRITE_CLEAN_FULL],
            i_op[REQ_WRITE_EVICT_FULL]: begin
          o_need_line = 1'b1;
          if (fact.first) begin
            o_send_dbid = 1'b1;
            o_exp_wdata = 1'b1;
            o_then_result = 1'b1;
            o_ctx = '0;
            o_ctx.phase = CTX_WDATA;
            o_ctx.listed = fact.listed || fact.blind;
            o_ctx.untrusted = fact.blind;
            if (i_op[REQ_WRITE_CLEAN_FULL]) begin
              if (fact.has_owner && !i_owner_other && current.state == SF_OWNED) begin
                next_entry = shape(current.presence, 1'b0, '0, '0, i_tag);
                next_valid = (current.presence != '0);
              end
            end else begin
              next_entry = shape(fact.others, i_owner_other, current.owner, i_owner_vec, i_tag);
              next_valid = (fact.others != '0);
            end
          end else begin
            o_mem_wr   = (ctx.listed || fact.blind) && i_pass.wdata_valid && i_pass.wdata.resp[2];
            o_mem_full = !i_op[REQ_WRITE_BACK_PTL];
          end
        end

        // Writes from requesters that hold no copy
        i_op[REQ_WRITE_UNIQUE_FULL], i_op[REQ_WRITE_UNIQUE_PTL], i_op[REQ_WRITE_NO_SNP_FULL],
            i_op[REQ_WRITE_NO_SNP_PTL]: begin
          o_need_line = 1'b1;
          o_mem_full  = i_op[REQ_WRITE_UNIQUE_FULL] || i_op[REQ_WRITE_NO_SNP_FULL];
          if (fact.first && fact.dwt) begin
            // Memory takes the data from the requester, so no line is needed
            o_need_line = 1'b0;
            o_mem_wr = 1'b1;
            o_exp_mem = 1'b1;
            o_dwt = 1'b1;
            if (fact.snoop_holders) begin
              o_snp_valid = 1'b1;
              o_snp_op = o_mem_full ? SNP_MAKE_INVALID : SNP_CLEAN_INVALID;
              o_snp_targets = fact.holder_targets;
              o_exp_snoop = 1'b1;
              o_then_result = 1'b1;
              o_ctx = '0;
              o_ctx.phase = CTX_SNOOP;
              o_ctx.snp_all = 1'b1;
              o_ctx.dwt = 1'b1;
            end else begin
              o_then_comp = 1'b1;
              next_entry  = shape(fact.others, 1'b0, '0, '0, i_tag);
              next_valid = (fact.others != '0);
            end
          end else if (fact.first) begin
            o_send_dbid = 1'b1;
            o_exp_wdata = 1'b1;
            o_then_result = 1'b1;
            o_ctx = '0;
            o_ctx.phase = CTX_WDATA;
            if (fact.snoop_holders) begin
              o_snp_valid = 1'b1;
              o_snp_op = o_mem_full ? SNP_MAKE_INVALID : SNP_CLEAN_INVALID;
              o_snp_targets = fact.holder_targets;
              o_exp_snoop = 1'b1;
              o_ctx.phase = CTX_SNOOP_WDATA;
              o_ctx.snp_all = 1'b1;
              o_ctx.untrusted = fact.blind;
            end
          end else if (ctx.dwt) begin
            o_need_line = 1'b0;
            o_dwt = 1'b1;
            o_then_comp = 1'b1;
            next_entry = shape(i_pass.snp.kept, 1'b0, '0, '0, i_tag);
            next_valid = (i_pass.snp.kept != '0);
          end else if (ctx.drop) begin
            o_mem_wr = 1'b0;
          end else begin
            o_mem_wr = 1'b1;
            if (ctx.phase == CTX_SNOOP_WDATA) begin
              next_entry = shape(i_pass.snp.kept, 1'b0, '0, '0, i_tag);
              next_valid = (i_pass.snp.kept != '0);
            end else begin
              next_entry = shape(fact.others, 1'b0, '0, '0, i_tag);
              next_valid = (fact.others != '0);
            end
          end
        end

        // Clean to memory, copies kept
        i_op[REQ_CLEAN_SHARED]: begin
          if (fact.first && fact.snoop_owner) begin
            o_need_line = 1'b1;
            o_snp_valid = 1'b1;
            o_snp_op = SNP_CLEAN_SHARED;
            o_snp_targets = fact.owner_targets;
            o_exp_snoop = 1'b1;
            o_then_result = 1'b1;
            o_ctx = '0;
            o_ctx.phase = CTX_SNOOP;
            o_ctx.snp_all = fact.blind;
            o_ctx.untrusted = fact.blind;
          end else begin
            o_then_comp = 1'b1;
            if (!fact.first) begin
              o_mem_wr = fact.data_dirty && fact.line_data;
              next_entry = fact.blind ? fact.rebuilt :
                  shape(fact.after, current.state == SF_UNIQUE, current.owner, i_owner_vec, i_tag);
              next_valid = (fact.after != '0);
            end
          end
        end

        // Atomics: gather the line and the operand, compute in the data buffer, then
        // write the new line back and complete from the operand line
        i_op[REQ_ATOMIC_STORE], i_op[REQ_ATOMIC_LOAD], i_op[REQ_ATOMIC_SWAP],
            i_op[REQ_ATOMIC_COMPARE]: begin
          o_need_line = 1'b1;
          if (fact.first) begin
            o_need_operand = 1'b1;
            o_send_dbid = 1'b1;
            o_dbid_op = RSP_DBID_RESP;
            o_exp_wdata = 1'b1;
            o_then_result = 1'b1;
            o_mem_rd = !fact.snoop_owner;
            o_exp_mem = !fact.snoop_owner;
            o_ctx = '0;
            o_ctx.phase = CTX_WDATA;
            o_ctx.mem_rd = !fact.snoop_owner;
            o_ctx.untrusted = fact.blind;
            if (fact.snoop_holders) begin
              o_snp_valid = 1'b1;
              o_snp_op = SNP_UNIQUE;
              o_snp_targets = fact.holder_targets;
              o_snp_ret_valid = fact.snoop_owner;
              o_snp_ret_all = fact.blind;
              o_exp_snoop = 1'b1;
              o_ctx.phase = CTX_SNOOP_WDATA;
              o_ctx.snp_all = 1'b1;
            end
          end else if (!i_pass.alu_done) begin
            o_then_result = 1'b1;
            if (!ctx.mem_rd && !fact.line_data) begin
              o_mem_rd = 1'b1;
              o_exp_mem = 1'b1;
              o_ctx.mem_rd = 1'b1;
            end else begin
              o_alu_valid = 1'b1;
              o_exp_alu   = 1'b1;
            end
          end else begin
            // A malformed request leaves the line unchanged, and it is still written
            // back because it may hold dirty data taken from the owner
            o_mem_wr = 1'b1;
            next_entry = '0;
            next_valid = 1'b0;
            o_monitor_valid = 1'b1;
            o_resp_err = i_pass.alu_malformed ? RESP_ERR_NDERR :
                i_pass.alu_derr ? RESP_ERR_DERR : RESP_ERR_OK;
            if (i_op[REQ_ATOMIC_STORE]) begin
              o_then_comp = 1'b1;
            end else begin
              o_then_compdata = 1'b1;
            end
          end
        end

        // Stash requests reach the table as the plain requests they extend, so anything
        // else is an opcode the slice does not serve
        default: begin
          o_then_comp = 1'b1;
          o_resp_err  = RESP_ERR_NDERR;
        end
      endcase

      // Remember a forwarding snoop, so that only its answer can count as forwarded
      if (fact.first && o_direct && o_snp_valid) begin
        o_ctx.fwd = 1'b1;
      end

      // Complete a forwarded read at the owner's answer; the slice sends no data
      if (fact.fwded) begin
        o_mem_rd = 1'b0;
        o_exp_mem = 1'b0;
        o_then_compdata = 1'b0;
        o_direct = 1'b1;
        o_resp = i_pass.snp.fwd_state;
        next_entry = fact.fwd_entry;
        next_valid = fwd_valid;
      end

      // Empty the monitor slots of the line where the flow is decided
      if (fact.first && fact.unique_grant) begin
        o_monitor_valid = 1'b1;
      end

      // Carry the passed exclusive store to the response that completes it
      if (fact.excl_pass && o_then_result) begin
        o_ctx.exok = 1'b1;
      end
      if ((fact.excl_pass || ctx.exok) && (o_then_comp || o_send_dbid) &&
          o_resp_err == RESP_ERR_OK) begin
        o_resp_err = RESP_ERR_EXOK;
      end
    end

    // Read memory straight to the requester for a UC or I grant that neither the SLC
    // serves nor takes. S4 applies it after the SLC decision, which it does not change,
    // to keep it off the path through that decision.
    o_dmt = i_dmt_ok && !fact.blind && !i_pass.excl && read_op && o_mem_rd &&
        o_then_compdata && !ctx.fill && (o_resp == RESP_UC || o_resp == RESP_I) && !i_slc_hit &&
        !i_slc_alloc && !fact.partial;

    decided_completed = o_ctx.completed;
    o_ctx.completed = completed_now || (ctx.completed && !ctx_cleared);

    o_entry = next_entry;
    o_entry_valid = next_valid;
    o_entry_wr = i_hit ? (next_entry != current) : (next_entry.state != SF_INVALID);
  end

  // Assertions

`ifndef SYNTHESIS
  a_no_self_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_snp_valid |-> (o_snp_targets & req_bit) == '0 &&
                   o_snp_targets != '0)
  else $error("snoop to the requester or to no one");

  a_blind_snoops_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && fact.blind && o_snp_valid |-> o_snp_targets == all_others)
  else $error("snoop in an untrusted set missed a requester");

  a_blind_read_snoops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && fact.blind && fact.first && is_read(
      i_pass.opcode
  ) |-> o_snp_valid && !o_mem_rd)
  else $error("read in an untrusted set went to memory without a snoop");

  a_no_parallel_read_blind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && fact.blind && o_snp_valid |-> !o_mem_rd)
  else $error("memory read in parallel with a broadcast snoop");

  a_ret_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_snp_ret_valid && !o_snp_ret_all |->
                   o_snp_valid && o_snp_targets[o_snp_ret_rn])
  else $error("RetToSrc to a requester that is not snooped");

  a_ret_all_blind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_snp_ret_all |-> o_snp_ret_valid && fact.blind)
  else $error("RetToSrc to every target outside an untrusted set");

  a_events_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> o_exp_snoop == o_snp_valid &&
                   o_exp_mem == (o_mem_rd || (o_dwt && o_mem_wr)))
  else $error("expected events differ from the commands");

  a_one_memory_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(o_mem_rd && o_mem_wr))
  else $error("memory read and write from one pass");

  a_one_final_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(
      {o_then_result, o_then_compdata, o_then_comp}
  ))
  else $error("more than one final action");

  a_result_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_then_result |-> (o_exp_snoop || o_exp_wdata || o_exp_mem || o_exp_alu ||
                   (fact.complete_now && o_mem_wr)) && o_ctx.phase != CTX_FIRST)
  else $error("result pass asked for with nothing to wait for");

  a_dbid_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_send_dbid |-> fact.first && o_exp_wdata)
  else $error("DBID sent outside the request pass");

  a_completed_from_branches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> decided_completed == o_ctx.completed)
  else $error("completed flag differs from the one the table decided");

  a_entry_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> o_entry_valid == (o_entry.state != SF_INVALID))
  else $error("entry validity differs from the entry's state");

  a_entry_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> (o_entry.state == SF_INVALID) == (o_entry.presence == '0) &&
                   (o_entry.state != SF_UNIQUE ||
                    o_entry.presence == (rnf_vec_t'(1) << o_entry.owner)) &&
                   (o_entry.state != SF_OWNED ||
                    (o_entry.presence[o_entry.owner] &&
                     o_entry.presence != (rnf_vec_t'(1) << o_entry.owner))))
  else $error("SF entry with an inconsistent owner or current.presence");

  a_monitor_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_exp_monitor |-> !o_snp_valid && !o_mem_rd && !o_mem_wr &&
                   !o_send_dbid && !o_then_result && !o_then_compdata && !o_then_comp &&
                   o_monitor_valid && o_monitor_op == MONITOR_EXCL_STORE)
  else $error("exclusive store acted before the monitor decided it");

  a_forward_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_snp_valid && o_snp_op inside {SNP_ONCE_FWD, SNP_CLEAN_FWD,
                   SNP_SHARED_FWD, SNP_NOT_SHARED_DIRTY_FWD, SNP_UNIQUE_FWD} |->
                   $onehot(
      o_snp_targets
  ) && o_direct && !fact.blind && !i_pass.excl && !o_mem_rd)
  else $error("forwarding snoop to more than one target or where DCT is not allowed");

  a_direct_no_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_direct |-> !o_then_compdata && !o_then_comp && !o_dmt)
  else $error("direct transfer with a completion from the slice");

  a_dwt_no_dbid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_dwt |-> !o_send_dbid && !o_exp_wdata && !o_need_line)
  else $error("direct write asked the requester for its data");
`endif

endmodule
