// Stash decisions

module ehn_stash
  import ehn_pkg::*;
  import ehn_tagpipe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_first,
    input logic i_target_ok,
    input rnf_idx_t i_target,
    input rnf_vec_t i_target_bit,
    input logic i_stash_write,
    input logic i_stash_once,
    input pass_req_t i_pass,
    input look_t i_look,
    input logic i_blind,
    input logic [SF_TAG_W-1:0] i_tag,
    output logic o_stash,
    output pass_req_t o_table_pass,
    output sf_entry_t o_table_entry,
    output rnf_vec_t o_table_owner_vec,
    output rnf_vec_t o_table_req_bit,
    output logic o_table_others_any,
    output logic o_table_owner_other,
    input flow_dec_t i_table,
    output flow_dec_t o_dec,
    output pass_req_t o_slc_pass
);

  flow_ctx_t ctx;
  logic first;
  logic write_stash;
  logic once;
  rnf_idx_t target;
  rnf_vec_t target_bit;
  logic target_ok;
  sf_entry_t current;
  logic has_owner;
  rnf_vec_t owner_bit;
  sf_entry_t view;
  logic view_owner;
  logic view_others;
  logic once_live;
  logic blind;
  logic may_keep;
  logic got_data;
  logic pull;
  logic reread;
  rnf_vec_t left;
  sf_entry_t refused;
  sf_entry_t sole;
  snp_op_e stash_op;
  logic unused_fields;

  assign unused_fields = ^{i_look, i_pass};

  // Take the target as checked in S3
  assign target = i_target;
  assign target_bit = i_target_bit;
  assign target_ok = i_target_ok;

  // Classify the pass
  always_comb begin
    ctx = i_pass.ctx;
    first = i_first;
    write_stash = i_stash_write;
    once = i_stash_once;
    o_stash = write_stash || once;
    blind = i_blind;

    current = i_look.entry;
    has_owner = (current.state == SF_UNIQUE) || (current.state == SF_OWNED);
    owner_bit = i_look.owner_vec;

    // A StashOnce requester sends from I, as a reader does, so a listing of it is stale and
    // is dropped at the request pass. The slice never snoops the requester. The entry
    // without it is built from the facts that S3 worked out for the hit way.
    view = current;
    view_owner = has_owner;
    view_others = i_look.current_others;
    if (once && first && !blind) begin
      view = '0;
      if (i_look.view_held) begin
        view.state = SF_SHARED;
        view.tag = i_tag;
        view.presence = current.presence & ~i_look.req_bit;
      end
      if (i_look.view_owner) begin
        view.state = i_look.view_sole ? SF_UNIQUE : SF_OWNED;
        view.owner = current.owner;
      end
      view_owner = i_look.view_owner;
      view_others = i_look.view_others;
    end
    once_live = first ? target_ok : !ctx.stash_fill;

    // Allocate clean memory data only where the group takes copy-back data and no cache
    // can hold the line dirty
    may_keep = !i_look.slc_hit_any && (i_look.policy != ALLOC_NONE) && i_look.allow_any &&
        !i_look.fenced && !blind;

    // Partial snoop data counts only once memory has completed it in the data buffer
    got_data = !first && (i_pass.snp_valid || ctx.completed) && i_pass.snp.got_data &&
        !(i_pass.snp.data_ptl && !(ctx.completed && ctx.mem_rd));
    pull = i_pass.snp_valid && i_pass.snp.data_pull;
    reread = ctx.stash_read || !i_pass.has_line;

    case (i_pass.opcode)
      REQ_STASH_ONCE_SHARED: stash_op = SNP_STASH_SHARED;
      REQ_STASH_ONCE_UNIQUE: stash_op = SNP_STASH_UNIQUE;
      default: stash_op = SNP_UNIQUE_STASH;
    endcase
  end

  // Build the entries the stash result gives
  always_comb begin
    sole = '0;
    sole.state = SF_UNIQUE;
    sole.tag = i_tag;
    sole.presence = target_bit;
    sole.owner = target;

    // List a refusing target by its answer; the owner mark goes with its bit
    left = (current.presence & ~target_bit) | (i_pass.snp.kept & target_bit);
    refused = shape(left, has_owner, current.owner, owner_bit, i_tag);
  end

  // Show the decision table a stash request as the plain request it extends. A StashOnce is
  // a read on behalf of the target, so the target stands in for the requester.
  always_comb begin
    o_table_pass = i_pass;
    o_table_pass.excl = i_pass.excl && !o_stash;
    o_table_entry = view;
    o_table_owner_vec = view_owner ? owner_bit : '0;
    o_table_req_bit = i_look.req_bit;
    o_table_others_any = i_look.others_any;
    o_table_owner_other = i_look.owner_other;
    case (i_pass.opcode)
      REQ_WRITE_UNIQUE_FULL_STASH: o_table_pass.opcode = REQ_WRITE_UNIQUE_FULL;
      REQ_WRITE_UNIQUE_PTL_STASH: o_table_pass.opcode = REQ_WRITE_UNIQUE_PTL;
      REQ_STASH_ONCE_SHARED: o_table_pass.opcode = REQ_READ_SHARED;
      REQ_STASH_ONCE_UNIQUE: o_table_pass.opcode = REQ_READ_UNIQUE;
      default: ;
    endcase

    // Select the target by the class that S1 decoded. A select decoded here from the
    // opcode reached most of the table through a deep buffer tree.
    if (once) begin
      o_table_pass.rn = rn_idx_t'(target);
      o_table_pass.is_rnf = 1'b1;
      o_table_req_bit = target_bit;
      o_table_others_any = view_others;
      o_table_owner_other = view_owner && !i_look.target_owner;
    end
  end

  // Start a decision that sends nothing and keeps the given entry
  function automatic flow_dec_t quiet(input flow_ctx_t flow, input sf_entry_t entry);
    flow_dec_t dec;
    dec = '0;
    dec.mem_full = 1'b1;
    dec.dbid_op = RSP_COMP_DBID_RESP;
    dec.ctx = flow;
    dec.resp_err = RESP_ERR_OK;
    dec.entry = entry;
    return dec;
  endfunction

  // Add the stash snoop to the target, whose answer comes back in a result pass
  function automatic flow_dec_t offer(input flow_dec_t dec, input snp_op_e op,
                                      input rnf_vec_t snooped);
    flow_dec_t out;
    out = dec;
    out.snp_valid = 1'b1;
    out.snp_op = op;
    out.snp_targets = snooped;
    out.snp_ret_valid = 1'b0;
    out.snp_ret_all = 1'b0;
    out.snp_ret_rn = '0;
    out.exp_snoop = 1'b1;
    out.then_result = 1'b1;
    out.ctx.stash = 1'b1;
    return out;
  endfunction

  // Decide
  always_comb begin
    o_dec = i_table;
    o_dec.comp_now = 1'b0;
    o_dec.to_stash = 1'b0;
    o_slc_pass = i_pass;

    if (o_stash) begin
      o_dec.direct = 1'b0;
      o_dec.dmt = 1'b0;
      o_dec.dwt = 1'b0;

      // Send the line that a pull has just written to the SLC
      if (ctx.fill) begin
        o_dec.resp = ctx.stash_resp;
        o_dec.to_stash = 1'b1;

        // Stash result: a pull takes the line, a refusal leaves it to the SLC or memory
      end else if (ctx.stash) begin
        o_dec = quiet(ctx, current);
        if (pull) begin
          o_dec.need_line = 1'b1;
          o_dec.mem_rd = reread;
          o_dec.exp_mem = reread;
          o_dec.then_compdata = 1'b1;
          o_dec.to_stash = 1'b1;
          o_dec.resp = ctx.stash_resp;

          // A unique grant lets the target write without a request, so no exclusive may pass
          o_dec.monitor_valid = (ctx.stash_resp[1:0] == RESP_UC[1:0]);
          o_dec.monitor_op = MONITOR_CLEAR;
          if (write_stash || ctx.stash_resp == RESP_UC) begin
            o_dec.entry = sole;
          end
        end else begin
          o_dec.entry = refused;
          if (!reread) begin
            o_dec.need_line = 1'b1;
            o_dec.mem_wr = write_stash;
            o_slc_pass.opcode = write_stash ? REQ_WRITE_BACK_FULL : REQ_WRITE_EVICT_FULL;
            o_slc_pass.wdata_valid = 1'b1;
            o_slc_pass.wdata.resp = write_stash ? RESP_UD_PD : RESP_UC;
            o_slc_pass.ctx.listed = 1'b1;
          end else if (once && may_keep && (refused.state == SF_SHARED ||
                                            refused.state == SF_INVALID)) begin
            o_dec.need_line = 1'b1;
            o_dec.mem_rd = 1'b1;
            o_dec.exp_mem = 1'b1;
            o_dec.then_result = 1'b1;
            o_dec.ctx.stash = 1'b0;
            o_dec.ctx.stash_fill = 1'b1;
          end
        end

        // Fallback: memory data read for the SLC, allocated as a clean copy-back
      end else if (ctx.stash_fill) begin
        o_dec = quiet(ctx, current);
        o_dec.need_line = 1'b1;
        o_slc_pass.opcode = REQ_WRITE_EVICT_FULL;
        o_slc_pass.wdata_valid = 1'b1;
        o_slc_pass.wdata.resp = RESP_UC;
        o_slc_pass.ctx.listed = 1'b1;

        // StashOnce without a target: Comp at once, and the line kept in the SLC where it misses
      end else if (once && !once_live) begin
        o_dec = quiet(ctx, view);
        o_dec.resp = RESP_I;
        if (may_keep && !view_owner) begin
          o_dec.comp_now = 1'b1;
          o_dec.need_line = 1'b1;
          o_dec.mem_rd = 1'b1;
          o_dec.exp_mem = 1'b1;
          o_dec.then_result = 1'b1;
          o_dec.ctx = '0;
          o_dec.ctx.phase = CTX_SNOOP;
          o_dec.ctx.stash_fill = 1'b1;
        end else begin
          o_dec.then_comp = 1'b1;
        end

        // StashOnce: the line read for it is in, so offer it now
      end else if (ctx.stash_offer) begin
        o_dec = offer(quiet(ctx, current), stash_op, target_bit);
        o_dec.need_line = 1'b1;
        o_dec.ctx.stash_offer = 1'b0;
        o_dec.ctx.stash_read = i_look.slc_hit_any || !i_pass.has_line;

        // StashOnce: let the table complete partial snoop data first
      end else if (once && i_table.ctx.completed && !ctx.completed) begin
        o_dec.entry = current;

        // StashOnce: gather the line as the read would, but offer it to the target first
      end else if (once) begin
        o_dec.comp_now = first;
        o_dec.resp = first ? RESP_I : i_table.resp;
        o_dec.resp_err = first ? RESP_ERR_OK : i_table.resp_err;
        o_dec.mem_rd = 1'b0;
        o_dec.exp_mem = 1'b0;
        o_dec.ctx.mem_rd = 1'b0;
        o_dec.snp_targets = i_table.snp_targets & ~i_look.req_bit;

        // The target may hold the line already, so the request pass only adds it
        if (first) begin
          o_dec.entry = add_holder(view, target_bit, i_tag);
        end
        // Read the line before the offer. The SLC serves a hit on a pull instead, and a read
        // in a fenced set is left to the pull too, whose CompData then carries the poison.
        if (i_table.then_compdata && !got_data && !i_look.fenced) begin
          o_dec.then_compdata = 1'b0;
          o_dec.then_result = 1'b1;
          o_dec.need_line = 1'b1;
          o_dec.mem_rd = i_table.mem_rd;
          o_dec.exp_mem = i_table.mem_rd;
          o_dec.ctx.phase = CTX_SNOOP;
          o_dec.ctx.stash_offer = 1'b1;
          o_dec.ctx.stash_resp = {1'b0, i_table.resp[1:0]};
        end else if (i_table.then_compdata) begin
          o_dec.then_compdata = 1'b0;
          o_dec.need_line = 1'b1;
          o_dec = offer(o_dec, stash_op, target_bit);
          o_dec.ctx.phase = CTX_SNOOP;
          o_dec.ctx.stash_read = !got_data;
          o_dec.ctx.stash_resp = (i_table.resp == RESP_SD_PD) ? RESP_SC : {1'b0, i_table.resp[1:0]};

          // Write dirty snoop data home before the offer, as a copy-back would be
          if (i_table.resp[2]) begin
            o_dec.mem_wr = 1'b1;
            o_dec.mem_full = 1'b1;
            o_slc_pass.opcode = REQ_WRITE_BACK_FULL;
          end
        end

        // Write stash: the plain write with the target listed from the request pass. The
        // owner returns its copy, which completes a partial line.
      end else if (target_ok && first) begin
        o_dec.entry = add_holder(i_table.entry, target_bit, i_tag);
        if (i_pass.opcode == REQ_WRITE_UNIQUE_PTL_STASH && i_table.snp_valid &&
            (blind || i_look.owner_other)) begin
          o_dec.snp_ret_valid = 1'b1;
          o_dec.snp_ret_all = blind;
          o_dec.snp_ret_rn = current.owner;
        end

        // Once the data is in, offer the full line. A partial line with no snoop data
        // is completed from memory, or goes home first when the SLC holds the line or its set
        // is fenced, and a pull then reads it back.
      end else if (target_ok) begin
        o_dec.mem_wr = 1'b0;
        o_dec.entry = add_holder(i_table.entry, target_bit, i_tag);
        o_dec = offer(o_dec, stash_op, target_bit);
        o_dec.ctx.phase = CTX_SNOOP;
        o_dec.ctx.stash_resp = RESP_UD_PD;
        if (i_pass.opcode == REQ_WRITE_UNIQUE_PTL_STASH && !got_data) begin
          if (i_look.slc_hit_any || i_look.fenced) begin
            o_dec.mem_wr = 1'b1;
            o_dec.ctx.stash_read = 1'b1;
          end else begin
            o_dec.mem_rd  = 1'b1;
            o_dec.exp_mem = 1'b1;
          end
        end

        // Without a target the full line is allocated like copy-back data
      end else if (!first && i_pass.opcode == REQ_WRITE_UNIQUE_FULL_STASH) begin
        o_slc_pass.opcode = REQ_WRITE_BACK_FULL;
      end

      o_dec.entry_wr = i_look.hit_any ? (o_dec.entry != current) :
          (o_dec.entry.state != SF_INVALID);
    end
  end

  // Assertions

`ifndef SYNTHESIS
  a_view_from_s3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && once |-> view == ((first && !blind) ? shape(
      current.presence & ~i_look.req_bit, has_owner, current.owner, owner_bit, i_tag
  ) : current) && view_owner == (view.state == SF_UNIQUE || view.state == SF_OWNED) &&
                   o_table_others_any == ((view.presence & ~target_bit) != '0) &&
                   o_table_owner_other == (view_owner && (owner_bit & ~target_bit) != '0))
  else $error("StashOnce view from S3 differs from the entry");

  a_first_from_s3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> first == ((ctx.phase == CTX_FIRST) && !ctx.fill))
  else $error("request-pass flag from S3 differs from the context");

  a_stash_snoop_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_stash && o_dec.snp_valid &&
                   o_dec.snp_op inside {SNP_UNIQUE_STASH, SNP_STASH_SHARED, SNP_STASH_UNIQUE} |->
                   target_ok && o_dec.snp_targets == target_bit && !o_dec.snp_ret_valid &&
                   o_dec.then_result && o_dec.ctx.stash)
  else $error("stash snoop to a target that is not valid, or with RetToSrc");

  a_no_requester_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_stash && o_dec.snp_valid |->
                   (o_dec.snp_targets & i_look.req_bit) == '0)
  else $error("stash request snooped its own requester");

  a_no_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_stash |-> !o_dec.direct && !o_dec.dmt && !o_dec.dwt)
  else $error("direct transfer for a stash request");

  a_to_stash_with_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_dec.to_stash |-> o_stash && o_dec.then_compdata && o_dec.need_line)
  else $error("stash CompData without a line");

  a_comp_now_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_dec.comp_now |-> once && first && o_dec.resp == RESP_I &&
                   !o_dec.then_comp && !o_dec.then_compdata)
  else $error("early Comp outside a StashOnce request pass");

  a_one_final_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && o_stash |-> $onehot0(
      {o_dec.then_result, o_dec.then_compdata, o_dec.then_comp}
  ))
  else $error("more than one final action");

  a_one_memory_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_stash |-> !(o_dec.mem_rd && o_dec.mem_wr))
  else $error("memory read and write from one stash pass");
`endif

endmodule
