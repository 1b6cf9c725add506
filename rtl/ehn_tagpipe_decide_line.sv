// Tag-pipe line facts for the decision table

module ehn_tagpipe_decide_line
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
    input logic i_dwt_ok,
    input logic i_slc_hit,
    input logic i_slc_alloc,
    output decide_facts_t o_facts,
    output logic o_fwd_valid
);

  decide_facts_t f;
  flow_ctx_t ctx;
  rnf_vec_t req_bit;
  rnf_vec_t presence;
  rnf_vec_t owner_bit;
  rnf_vec_t others;
  rnf_vec_t all_others;
  logic listed;
  rnf_vec_t after_others;
  rnf_idx_t first_holder;
  logic several;
  sf_entry_t current;
  logic fwd_unique;
  rnf_vec_t req_fwd;
  logic excl_store;
  logic snp_data;
  logic drop_req;
  rnf_vec_t keep_mask;
  logic data_kept;
  logic unique_kept;

  // Fields of the pass and the entry that the facts do not read
  logic unused_fields;
  assign unused_fields = ^{i_pass, i_op, ctx, current, i_clk, i_rst_n, i_valid, i_dct_ok,
                           i_owner_other, i_others_any};

  // Look at the line; the entry is all zero on a miss
  always_comb begin
    f = '0;
    current = i_entry;
    ctx = i_pass.ctx;
    f.first = i_first;

    // Trust no entry in a degraded set, under broadcast, or in a flow that began so
    f.blind = i_blind;
    req_bit = i_req_bit;

    // Take the requester as the only holder, in the unique state
    if (i_pass.is_rnf) begin
      f.sole.state = SF_UNIQUE;
      f.sole.tag = i_tag;
      f.sole.presence = req_bit;
      f.sole.owner = i_pass.rn[RNF_IDX_W-1:0];
    end

    presence = current.presence;
    f.has_owner = (current.state == SF_UNIQUE || current.state == SF_OWNED);
    owner_bit = i_owner_vec;
    others = presence & ~req_bit;
    all_others = ~req_bit;
    listed = (presence & req_bit) != '0;
    f.others = others;
    f.listed = listed;

    // Pick snoop targets; a blind flow snoops every other RN-F. Whether it snoops at
    // all is worked out in S3.
    f.snoop_owner = i_snoop_owner;
    f.snoop_holders = i_snoop_holders;
    f.owner_targets = f.blind ? all_others : owner_bit;
    f.holder_targets = f.blind ? all_others : f.others;

    // Drop the requester's listing for a read that leaves no copy. The requester reads
    // from I, so the listing is stale.
    drop_req = i_op[REQ_READ_NO_SNP] || i_op[REQ_READ_ONCE];
    keep_mask = drop_req ? ~req_bit : '1;

    // Holders left after the snoop of the previous pass
    if (ctx.snp_all) begin
      f.after = (presence & req_bit & keep_mask) | i_pass.snp.kept;
    end else begin
      f.after = ((presence & ~owner_bit) | (i_pass.snp.kept & owner_bit)) & keep_mask;
    end
    after_others = f.after & ~req_bit;

    // Assume other holders when the row lost the line after a snoop of the owner alone,
    // because it no longer shows the sharers
    f.alone = (after_others == '0) && !(i_untrusted && !ctx.snp_all);
    // The tracker keeps the snoop result for the passes after the completion, but marks
    // it valid only in the pass right after the snoop
    snp_data = !f.first && (i_pass.snp_valid || ctx.completed) && i_pass.snp.got_data;
    f.data_dirty = snp_data && i_pass.snp.data_pd;
    f.data_invalid = (i_pass.snp.data_resp[1:0] == RESP_I[1:0]);

    // Tell the snoop-every-holder flows apart
    f.upgrade = i_op[REQ_CLEAN_UNIQUE] || i_op[REQ_MAKE_UNIQUE];
    f.cleaning = i_op[REQ_CLEAN_UNIQUE] || i_op[REQ_CLEAN_INVALID];

    // Rebuild an entry from the responses. The owner is a requester that owns the line and
    // keeps it, the holder that kept SD, or the holder whose data came back UC. A holder
    // whose data came back SC is a sharer.
    data_kept = i_pass.snp.got_data && ((f.after & i_data_vec) != '0);
    unique_kept = data_kept && (i_pass.snp.data_resp[1:0] == RESP_UC[1:0]);
    first_holder = first_rnf(f.after);
    several = more_than_one(f.after);
    if (f.has_owner && !i_owner_other && !drop_req) begin
      f.rebuilt = shape(f.after, 1'b1, current.owner, i_owner_vec, i_tag);
    end else if (i_pass.snp.sd_kept) begin
      f.rebuilt = shape(f.after, 1'b1, i_pass.snp.sd_owner, i_sd_vec, i_tag);
    end else if (unique_kept) begin
      f.rebuilt = shape(f.after, 1'b1, i_pass.snp.data_src, i_data_vec, i_tag);
    end else if (!several && !data_kept) begin
      // A lone holder that kept the line without data (SnpCleanShared) may hold it UC,
      // which the result does not tell from SC, so it is taken as the owner
      f.rebuilt = shape(f.after, 1'b1, first_holder, f.after, i_tag);
    end else begin
      f.rebuilt = shape(f.after, 1'b0, '0, '0, i_tag);
    end

    // Forward only from a trusted owner, and never for an exclusive
    f.fwd_ok = i_fwd_ok;

    // Rebuild the entry after a forwarded read: the owner by its final state, the
    // requester by the state it was sent. Whether it lists a holder is worked out
    // beside it, off the shape of the entry.
    f.fwded = !f.first && ctx.fwd && i_pass.snp_valid && i_pass.snp.fwded;
    fwd_unique = (i_pass.snp.fwd_state[1:0] == RESP_UC[1:0]);
    req_fwd = (i_pass.snp.fwd_state[1:0] != RESP_I[1:0]) ? req_bit : '0;
    if (i_op[REQ_READ_UNIQUE]) begin
      f.fwd_entry =
          shape(req_bit | i_pass.snp.kept, 1'b1, i_pass.rn[RNF_IDX_W-1:0], req_bit, i_tag);
      o_fwd_valid = ((req_bit | i_pass.snp.kept) != '0);
    end else if (i_op[REQ_READ_NO_SNP] || i_op[REQ_READ_ONCE]) begin
      f.fwd_entry = shape(f.after | req_fwd, f.has_owner, current.owner, i_owner_vec, i_tag);
      o_fwd_valid = ((f.after | req_fwd) != '0);
    end else if (fwd_unique) begin
      f.fwd_entry = shape(f.after | req_bit, 1'b1, i_pass.rn[RNF_IDX_W-1:0], req_bit, i_tag);
      o_fwd_valid = ((f.after | req_bit) != '0);
    end else if (i_pass.snp.sd_kept && f.after[i_pass.snp.sd_owner]) begin
      f.fwd_entry = shape(f.after | req_fwd, 1'b1, i_pass.snp.sd_owner, i_sd_vec, i_tag);
      o_fwd_valid = ((f.after | req_fwd) != '0);
    end else begin
      f.fwd_entry = shape(f.after | req_fwd, 1'b0, '0, '0, i_tag);
      o_fwd_valid = ((f.after | req_fwd) != '0);
    end

    // Split an exclusive store into the monitor's decision and the flow it picks
    excl_store = i_pass.excl &&
        (i_op[REQ_CLEAN_UNIQUE] || i_op[REQ_WRITE_NO_SNP_FULL] || i_op[REQ_WRITE_NO_SNP_PTL]);
    f.excl_ask = excl_store && f.first && !i_pass.monitor_done;
    f.excl_fail = excl_store && f.first && i_pass.monitor_done && !i_pass.exok;
    f.excl_pass = excl_store && f.first && i_pass.monitor_done && i_pass.exok;

    // Stores and unique grants that empty every monitor slot holding the line
    f.unique_grant = !i_pass.excl && (i_op[REQ_WRITE_UNIQUE_FULL] || i_op[REQ_WRITE_UNIQUE_PTL] ||
        i_op[REQ_WRITE_NO_SNP_FULL] || i_op[REQ_WRITE_NO_SNP_PTL] || i_op[REQ_READ_UNIQUE] ||
        i_op[REQ_CLEAN_UNIQUE] || i_op[REQ_MAKE_UNIQUE]);

    // Write to memory directly where the SLC neither holds nor takes the line
    if (i_op[REQ_WRITE_UNIQUE_FULL] || i_op[REQ_WRITE_NO_SNP_FULL]) begin
      f.dwt = i_dwt_ok && !f.blind && !i_pass.excl && !i_slc_hit && !i_slc_alloc;
    end else if (i_op[REQ_WRITE_UNIQUE_PTL] || i_op[REQ_WRITE_NO_SNP_PTL]) begin
      f.dwt = i_dwt_ok && !f.blind && !i_pass.excl && !i_slc_hit && !f.has_owner;
    end

    // Complete partial snoop data once, before the flow goes on as for SnpRespData. On an
    // SLC hit the snoop bytes are merged into the SLC line, which a later pass reads back,
    // because an SLC read replaces the whole data-buffer line. A ReadClean line goes home
    // the same way on a miss, and memory completes the others under the snoop bytes.
    // Partial writes use the snoop bytes as they are.
    f.partial = snp_data && i_pass.snp.data_ptl && !ctx.fill &&
        !(ctx.stash || ctx.stash_offer || ctx.stash_fill);
    f.complete_now = f.partial && !ctx.completed && !(i_op[REQ_WRITE_UNIQUE_FULL] ||
        i_op[REQ_WRITE_UNIQUE_PTL] || i_op[REQ_WRITE_NO_SNP_FULL] || i_op[REQ_WRITE_NO_SNP_PTL]);
    f.write_home = i_slc_hit || i_op[REQ_READ_CLEAN];

    // Count snoop data as the line only once it is whole in the data buffer
    f.line_data = snp_data && !(i_pass.snp.data_ptl && !(ctx.completed && ctx.mem_rd));

    // A ReadClean never takes dirty data, so its completed line went home first
    f.clean_read = i_op[REQ_READ_CLEAN] && f.partial;
  end

  assign o_facts = f;

  // Assertions

`ifndef SYNTHESIS
  a_decode_from_s3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_first == ((ctx.phase == CTX_FIRST) && !ctx.fill) &&
                   i_blind == (i_untrusted || ctx.untrusted) && i_op == op_hot(i_pass.opcode))
  else $error("pass decode from S3 differs from the pass");

  a_line_facts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_others_any == (f.others != '0) &&
                   i_owner_other == (f.has_owner && (owner_bit & ~req_bit) != '0))
  else $error("line facts from S3 differ from the entry");

  a_owner_vec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_owner_vec == (f.has_owner ? (rnf_vec_t'(1) << current.owner) : '0) &&
                   i_sd_vec == (rnf_vec_t'(1) << i_pass.snp.sd_owner) &&
                   i_data_vec == (rnf_vec_t'(1) << i_pass.snp.data_src))
  else $error("owner vectors from S3 differ from the entry");

  a_miss_no_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_hit |-> i_entry == '0)
  else $error("entry given with a miss");

  a_snoop_from_s3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_snoop_owner == (f.blind || i_owner_other) &&
                   i_snoop_holders == (f.blind || i_others_any) &&
                   i_fwd_ok == (i_dct_ok && !f.blind && !i_pass.excl))
  else $error("snoop facts from S3 differ from the entry");

  a_fwd_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> o_fwd_valid == (f.fwd_entry.state != SF_INVALID))
  else $error("forwarded entry's validity differs from its state");

  a_exclusive_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(
      {f.excl_ask, f.excl_fail, f.excl_pass}
  ))
  else $error("exclusive store decided two ways in one pass");

  a_complete_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && f.complete_now |-> !f.first && !f.line_data && !ctx.completed)
  else $error("partial snoop data completed twice");
`endif

endmodule
