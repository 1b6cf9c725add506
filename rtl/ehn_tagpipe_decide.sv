// Tag-pipe decision table

module ehn_tagpipe_decide
  import ehn_pkg::*;
(
    input pass_req_t i_pass,
    input logic i_hit,
    input sf_entry_t i_entry,
    input logic i_bcast,
    input logic [SF_TAG_W-1:0] i_tag,
    output logic o_need_line,
    output logic o_snp_valid,
    output snp_op_e o_snp_op,
    output rnf_vec_t o_snp_targets,
    output logic o_snp_ret_valid,
    output rnf_idx_t o_snp_ret_rn,
    output logic o_mem_rd,
    output logic o_mem_wr,
    output logic o_mem_full,
    output logic o_entry_wr,
    output sf_entry_t o_entry,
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
    output flow_ctx_t o_ctx
);

  // Flow context: phase in the low bits, facts kept between passes above
  localparam int CTX_PHASE_W = 2;
  localparam logic [CTX_PHASE_W-1:0] PHASE_FIRST = 2'd0;
  localparam logic [CTX_PHASE_W-1:0] PHASE_SNOOP = 2'd1;
  localparam logic [CTX_PHASE_W-1:0] PHASE_WDATA = 2'd2;
  localparam logic [CTX_PHASE_W-1:0] PHASE_SNOOP_WDATA = 2'd3;
  localparam int CTX_LISTED = 2;
  localparam int CTX_SNP_ALL = 3;
  localparam int CTX_MEM_RD = 4;

  logic [CTX_PHASE_W-1:0] phase;
  logic first;
  rnf_vec_t req_bit;
  rnf_vec_t presence;
  rnf_vec_t owner_bit;
  rnf_vec_t others;
  rnf_vec_t all_others;
  rnf_vec_t after;
  rnf_vec_t after_others;
  logic has_owner;
  logic owner_other;
  logic listed;
  logic snp_all;
  logic data_dirty;
  logic data_invalid;
  sf_entry_t current;
  sf_entry_t next_entry;

  // Build an entry from a presence vector and an optional owner
  function automatic sf_entry_t shape(input rnf_vec_t holders, input logic owned,
                                      input rnf_idx_t owner, input logic [SF_TAG_W-1:0] tag);
    sf_entry_t entry;
    entry = '0;
    if (holders != '0) begin
      entry.tag = tag;
      entry.presence = holders;
      if (owned && holders[owner]) begin
        entry.owner = owner;
        entry.state = (holders == (rnf_vec_t'(1) << owner)) ? SF_UNIQUE : SF_OWNED;
      end else begin
        entry.state = SF_SHARED;
      end
    end
    return entry;
  endfunction

  // Fields of the pass that the table does not read
  logic unused_pass;
  assign unused_pass = ^i_pass;

  // Look at the line
  always_comb begin
    current = i_hit ? i_entry : '0;
    phase = i_pass.ctx[CTX_PHASE_W-1:0];
    first = (phase == PHASE_FIRST);
    req_bit = i_pass.is_rnf ? (rnf_vec_t'(1) << i_pass.rn[RNF_IDX_W-1:0]) : '0;
    presence = current.presence;
    has_owner = i_hit && (current.state == SF_UNIQUE || current.state == SF_OWNED);
    owner_bit = has_owner ? (rnf_vec_t'(1) << current.owner) : '0;
    owner_other = has_owner && ((owner_bit & ~req_bit) != '0);
    others = presence & ~req_bit;
    all_others = ~req_bit;
    listed = (presence & req_bit) != '0;
    snp_all = i_pass.ctx[CTX_SNP_ALL];

    // Holders left after the snoop of the previous pass
    if (snp_all) begin
      after = (presence & req_bit) | i_pass.snp.kept;
    end else begin
      after = (presence & ~owner_bit) | (i_pass.snp.kept & owner_bit);
    end
    after_others = after & ~req_bit;
    data_dirty   = i_pass.snp_valid && i_pass.snp.got_data && i_pass.snp.data_pd;
    data_invalid = (i_pass.snp.data_resp[1:0] == RESP_I[1:0]);
  end

  // Decide
  always_comb begin
    o_need_line = 1'b0;
    o_snp_valid = 1'b0;
    o_snp_op = SNP_NOP;
    o_snp_targets = '0;
    o_snp_ret_valid = 1'b0;
    o_snp_ret_rn = '0;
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
    o_resp_err = (!first && i_pass.snp_valid) ? i_pass.snp.resp_err : RESP_ERR_OK;
    o_ctx = i_pass.ctx;
    next_entry = current;

    case (i_pass.opcode)

      // Reads that leave no copy
      REQ_READ_NO_SNP, REQ_READ_ONCE: begin
        o_need_line = 1'b1;
        if (first) begin
          if (owner_other) begin
            o_snp_valid = 1'b1;
            o_snp_op = SNP_ONCE;
            o_snp_targets = i_bcast ? all_others : owner_bit;
            o_snp_ret_valid = 1'b1;
            o_snp_ret_rn = current.owner;
            o_exp_snoop = 1'b1;
            o_then_result = 1'b1;
            o_ctx = {3'd0, 1'b0, i_bcast, 1'b0, PHASE_SNOOP};
          end else begin
            o_mem_rd = 1'b1;
            o_exp_mem = 1'b1;
            o_then_compdata = 1'b1;
          end
        end else begin
          next_entry = shape(after, has_owner, current.owner, i_tag);
          o_then_compdata = 1'b1;
          if (!(i_pass.snp_valid && i_pass.snp.got_data)) begin
            o_mem_rd  = 1'b1;
            o_exp_mem = 1'b1;
          end
        end
      end

      // Reads that may leave a shared copy
      REQ_READ_CLEAN, REQ_READ_SHARED, REQ_READ_NOT_SHARED_DIRTY: begin
        o_need_line = 1'b1;
        if (first) begin
          if (owner_other) begin
            o_snp_valid = 1'b1;
            if (current.state == SF_OWNED || i_pass.opcode == REQ_READ_CLEAN) begin
              o_snp_op = SNP_CLEAN;
            end else if (i_pass.opcode == REQ_READ_SHARED) begin
              o_snp_op = SNP_SHARED;
            end else begin
              o_snp_op = SNP_NOT_SHARED_DIRTY;
            end
            o_snp_targets = i_bcast ? all_others : owner_bit;
            o_snp_ret_valid = 1'b1;
            o_snp_ret_rn = current.owner;
            o_exp_snoop = 1'b1;
            o_then_result = 1'b1;
            o_ctx = {3'd0, 1'b0, i_bcast, 1'b0, PHASE_SNOOP};
          end else begin
            o_mem_rd = 1'b1;
            o_exp_mem = 1'b1;
            o_then_compdata = 1'b1;
            if (others != '0) begin
              o_resp = RESP_SC;
              next_entry = shape(presence | req_bit, 1'b0, '0, i_tag);
            end else begin
              o_resp = RESP_UC;
              if (i_pass.is_rnf) begin
                next_entry = shape(req_bit, 1'b1, i_pass.rn[RNF_IDX_W-1:0], i_tag);
              end
            end
          end
        end else begin
          o_then_compdata = 1'b1;
          if (data_dirty) begin
            // Give SD_PD while other sharers remain, so the new dirty copy is owned-shared
            o_resp = (after_others == '0) ? RESP_UD_PD : RESP_SD_PD;
            next_entry = shape(after | req_bit, 1'b1, i_pass.rn[RNF_IDX_W-1:0], i_tag);
          end else begin
            if (!(i_pass.snp_valid && i_pass.snp.got_data)) begin
              o_mem_rd  = 1'b1;
              o_exp_mem = 1'b1;
            end
            if (i_pass.snp.sd_kept && after[i_pass.snp.sd_owner]) begin
              o_resp = RESP_SC;
              next_entry = shape(after | req_bit, 1'b1, i_pass.snp.sd_owner, i_tag);
            end else if (after_others == '0 && (data_invalid || !i_pass.snp.got_data)) begin
              o_resp = RESP_UC;
              next_entry = shape(req_bit, 1'b1, i_pass.rn[RNF_IDX_W-1:0], i_tag);
            end else begin
              o_resp = RESP_SC;
              next_entry = shape(after | req_bit, 1'b0, '0, i_tag);
            end
          end
        end
      end

      // Read for a unique copy
      REQ_READ_UNIQUE: begin
        o_need_line = 1'b1;
        if (first) begin
          if (others != '0) begin
            o_snp_valid = 1'b1;
            o_snp_op = SNP_UNIQUE;
            o_snp_targets = i_bcast ? all_others : others;
            o_snp_ret_valid = owner_other;
            o_snp_ret_rn = current.owner;
            o_exp_snoop = 1'b1;
            o_then_result = 1'b1;
            o_mem_rd = !owner_other;
            o_exp_mem = !owner_other;
            o_ctx = {3'd0, !owner_other, 1'b1, 1'b0, PHASE_SNOOP};
          end else begin
            o_mem_rd = 1'b1;
            o_exp_mem = 1'b1;
            o_then_compdata = 1'b1;
            o_resp = RESP_UC;
            if (i_pass.is_rnf) begin
              next_entry = shape(req_bit, 1'b1, i_pass.rn[RNF_IDX_W-1:0], i_tag);
            end
          end
        end else begin
          o_then_compdata = 1'b1;
          o_resp = data_dirty ? RESP_UD_PD : RESP_UC;
          next_entry = shape(req_bit | i_pass.snp.kept, 1'b1, i_pass.rn[RNF_IDX_W-1:0], i_tag);
          if (!i_pass.ctx[CTX_MEM_RD] && !(i_pass.snp_valid && i_pass.snp.got_data)) begin
            o_mem_rd  = 1'b1;
            o_exp_mem = 1'b1;
          end
        end
      end

      // Upgrades
      REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: begin
        if (first && others != '0) begin
          o_need_line = (i_pass.opcode == REQ_CLEAN_UNIQUE);
          o_snp_valid = 1'b1;
          o_snp_op = (i_pass.opcode == REQ_CLEAN_UNIQUE) ? SNP_CLEAN_INVALID : SNP_MAKE_INVALID;
          o_snp_targets = i_bcast ? all_others : others;
          o_exp_snoop = 1'b1;
          o_then_result = 1'b1;
          o_ctx = {3'd0, 1'b0, 1'b1, 1'b0, PHASE_SNOOP};
        end else begin
          o_then_comp = 1'b1;
          o_resp = RESP_UC;
          o_mem_wr = !first && data_dirty && (i_pass.opcode == REQ_CLEAN_UNIQUE);
          if (i_pass.is_rnf) begin
            next_entry = shape(req_bit | (first ? '0 : i_pass.snp.kept), 1'b1,
                               i_pass.rn[RNF_IDX_W-1:0], i_tag);
          end
        end
      end

      // Silent drop made visible
      REQ_EVICT: begin
        o_then_comp = 1'b1;
        next_entry  = shape(others, owner_other, current.owner, i_tag);
      end

      // Copy-backs
      REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL: begin
        o_need_line = 1'b1;
        if (first) begin
          o_send_dbid = 1'b1;
          o_exp_wdata = 1'b1;
          o_then_result = 1'b1;
          o_ctx = {3'd0, 1'b0, 1'b0, listed || i_bcast, PHASE_WDATA};
          if (i_pass.opcode == REQ_WRITE_CLEAN_FULL) begin
            if (has_owner && !owner_other && current.state == SF_OWNED) begin
              next_entry = shape(presence, 1'b0, '0, i_tag);
            end
          end else begin
            next_entry = shape(others, owner_other, current.owner, i_tag);
          end
        end else begin
          o_mem_wr   = i_pass.ctx[CTX_LISTED] && i_pass.wdata_valid && i_pass.wdata.resp[2];
          o_mem_full = (i_pass.opcode != REQ_WRITE_BACK_PTL);
        end
      end

      // Writes from requesters that hold no copy
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL,
      REQ_WRITE_UNIQUE_PTL_STASH, REQ_WRITE_UNIQUE_FULL_STASH: begin
        o_need_line = 1'b1;
        o_mem_full = i_pass.opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_FULL,
                                           REQ_WRITE_UNIQUE_FULL_STASH};
        if (first) begin
          o_send_dbid = 1'b1;
          o_exp_wdata = 1'b1;
          o_then_result = 1'b1;
          o_ctx = {3'd0, 1'b0, 1'b0, 1'b0, PHASE_WDATA};
          if (others != '0) begin
            o_snp_valid = 1'b1;
            o_snp_op = o_mem_full ? SNP_MAKE_INVALID : SNP_CLEAN_INVALID;
            o_snp_targets = i_bcast ? all_others : others;
            o_exp_snoop = 1'b1;
            o_ctx = {3'd0, 1'b0, 1'b1, 1'b0, PHASE_SNOOP_WDATA};
          end
        end else begin
          o_mem_wr = 1'b1;
          if (phase == PHASE_SNOOP_WDATA) begin
            next_entry = shape(i_pass.snp.kept, 1'b0, '0, i_tag);
          end else begin
            next_entry = shape(others, 1'b0, '0, i_tag);
          end
        end
      end

      // Clean to memory, copies kept
      REQ_CLEAN_SHARED: begin
        if (first && owner_other) begin
          o_need_line = 1'b1;
          o_snp_valid = 1'b1;
          o_snp_op = SNP_CLEAN_SHARED;
          o_snp_targets = i_bcast ? all_others : owner_bit;
          o_exp_snoop = 1'b1;
          o_then_result = 1'b1;
          o_ctx = {3'd0, 1'b0, i_bcast, 1'b0, PHASE_SNOOP};
        end else begin
          o_then_comp = 1'b1;
          if (!first) begin
            o_mem_wr   = data_dirty;
            next_entry = shape(after, current.state == SF_UNIQUE, current.owner, i_tag);
          end
        end
      end

      // Clean or drop every copy
      REQ_CLEAN_INVALID, REQ_MAKE_INVALID: begin
        if (first && others != '0) begin
          o_need_line = (i_pass.opcode == REQ_CLEAN_INVALID);
          o_snp_valid = 1'b1;
          o_snp_op = (i_pass.opcode == REQ_CLEAN_INVALID) ? SNP_CLEAN_INVALID : SNP_MAKE_INVALID;
          o_snp_targets = i_bcast ? all_others : others;
          o_exp_snoop = 1'b1;
          o_then_result = 1'b1;
          o_ctx = {3'd0, 1'b0, 1'b1, 1'b0, PHASE_SNOOP};
        end else begin
          o_then_comp = 1'b1;
          o_mem_wr = !first && data_dirty && (i_pass.opcode == REQ_CLEAN_INVALID);
          next_entry = first ? '0 : shape(i_pass.snp.kept, 1'b0, '0, i_tag);
        end
      end

      // Stash, atomics and anything else are not served by this build
      default: begin
        o_then_comp = 1'b1;
        o_resp_err  = RESP_ERR_NDERR;
      end
    endcase

    o_entry = next_entry;
    o_entry_wr = i_hit ? (next_entry != current) : (next_entry.state != SF_INVALID);
  end

endmodule
