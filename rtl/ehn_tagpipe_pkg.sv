// Tag-pipe stage types

package ehn_tagpipe_pkg;

  import ehn_pkg::*;

  // One pass as it moves down the pipe. Victim passes fill kind, addr and line, and
  // maintenance passes kind, addr and the request.
  typedef struct packed {
    logic trk;
    logic maint;
    slc_maint_t m;
    logic arrays;
    logic may_write;  // may take a write slot at S4 ahead of a waiting victim pass
    logic stash_write;  // opcode classes decoded at S1, off the S4 decision path
    logic stash_once;
    pass_req_t pass;
    vb_id_t vb;
  } stage_t;

  // Lookup result registered into S4
  typedef struct packed {
    sf_entry_t [WAYS-1:0] row;
    logic hit_any;
    way_t hit_way;
    sf_entry_t entry;
    way_mask_t live;
    way_mask_t lock;
    way_mask_t held;  // ways that list a holder, errors not checked
    logic free_valid;
    way_t free_way;
    logic victim_valid;
    way_t victim_way;
    logic sf_single;
    logic sf_double;
    logic degraded;
    way_mask_t slc_hit;
    logic [PLRU_W-1:0] sfp_tree;  // reset to zero after a double-bit error
    logic sfp_single;
    logic sfp_double;
    logic [PLRU_W-1:0] slcp_tree;
    logic slcp_single;
    logic slcp_double;
    logic [VB_ENTRIES-1:0] vb_match;
    rnf_vec_t req_bit;  // the requester's presence bit, zero for an I/O requester
    logic others_any;  // the entry lists a holder other than the requester
    logic owner_other;  // the entry has an owner other than the requester
    rnf_vec_t owner_vec;  // the hit entry's owner as a bit, zero without an owner
    rnf_vec_t sd_vec;  // the owner that kept SD after the snoop, as a bit
    rnf_vec_t data_vec;  // the holder whose snoop data the result reports, as a bit
    logic view_held;  // the hit entry lists a holder other than the requester
    logic view_owner;  // the hit entry's owner is listed and is not the requester
    logic view_sole;  // the hit entry's owner is the only holder other than the requester
    logic view_others;  // holders other than the requester and the stash target
    logic current_others;  // holders other than the stash target
    logic target_owner;  // the hit entry has an owner, and it is the stash target
    slc_tag_entry_t [WAYS-1:0] slc_row;  // ways with a double-bit error read as invalid
    logic slc_fix;
    logic slc_bad;  // a tag had a double-bit error, and the row keeps only dirty good lines
    logic fenced;
    way_mask_t slc_lock;
    logic slc_hit_any;
    way_t slc_hit_way;
    slc_tag_entry_t slc_hit_entry;
    alloc_policy_e policy;
    logic allow_any;  // the group's mask allows some way
    logic alloc_valid;
    way_t alloc_way;
    logic alloc_dirty;  // the way chosen holds a dirty line, written back on allocation
    line_addr_t alloc_addr;
  } look_t;

  // Facts about the pass, worked out in S3 and registered, so that S4 only selects
  typedef struct packed {
    logic first;  // the request pass of the flow, not a fill
    logic excl_load;
    logic grant_op;  // an RN-F read that grants UC when it sends its data
    logic fwd_unique;  // the owner forwarded the line in UC
    logic is_request;
    logic may_claim;  // may take a write slot claimed by a victim pass
    logic atomic;
    logic cmo;
    logic read_unique;
    logic clean_shared;
    logic make_invalid;
    logic fill_now;  // the pass holds memory data for the SLC
    logic snp_data;  // the snoop result carries data
    logic untrusted;
    logic dct_ok;
    logic dmt_ok;
    logic dwt_ok;
    logic may_alloc_read;
    logic may_alloc_dirty;
    logic stash_target_ok;  // the stash target is an RN-F other than the requester, accepting
    rnf_idx_t stash_target;
    rnf_vec_t stash_target_bit;
    logic blind;  // the entry is not trusted, for the set or for the flow
  } prep_t;

  // Snoop facts of the decision table, worked out in S3 beside the tag compare
  typedef struct packed {
    logic snoop_owner;  // the flow snoops the owner, or every other RN-F where blind
    logic snoop_holders;  // the flow snoops the other holders, or every other RN-F
    logic fwd_ok;  // a trusted owner may forward the line
  } snoop_facts_t;

  // Table opcode with one bit per opcode value, so that S4 decodes no opcode
  localparam int REQ_OPS = 2 ** $bits(req_op_e);
  typedef logic [REQ_OPS-1:0] op_hot_t;

  // Copies of the pass fields that most S4 logic reads, one for each group of readers
  typedef struct packed {
    flow_ctx_t stash_ctx;
    req_op_e stash_opcode;
    flow_ctx_t table_ctx;
    req_op_e table_opcode;
    logic table_excl;
    op_hot_t table_op;
  } copy_t;

  // SLC decision for one pass. The allocation is an alternative that S4 takes only when
  // its resources are free; the rest is part of the pass.
  typedef struct packed {
    logic mem_rd;
    logic mem_wr;
    logic then_result;
    logic then_compdata;
    flow_ctx_t ctx;
    logic cmd_valid;
    slc_dcmd_op_e cmd_op;
    way_t cmd_way;
    logic exp_slc;
    logic write_back;  // a dirty copy goes to memory through a VICTIM command
    logic poisoned;  // memory data in a fenced set, sent with DERR
    logic alu_poisoned;  // an atomic computes on memory data read in a fenced set
    logic row_valid;
    way_t row_way;
    slc_tag_entry_t row_entry;
    logic touch;
    logic lock;
    way_t lock_way;
    logic alloc_want;
    slc_tag_entry_t alloc_entry;
  } slc_dec_t;

  // Flow decision of a tracker pass, before the SLC decision
  typedef struct packed {
    logic need_line;
    logic need_operand;
    logic snp_valid;
    snp_op_e snp_op;
    rnf_vec_t snp_targets;
    logic snp_ret_valid;
    logic snp_ret_all;
    rnf_idx_t snp_ret_rn;
    logic mem_rd;
    logic mem_wr;
    logic mem_full;
    logic entry_wr;
    sf_entry_t entry;
    logic exp_snoop;
    logic exp_mem;
    logic exp_wdata;
    logic send_dbid;
    rsp_op_e dbid_op;
    logic then_result;
    logic then_compdata;
    logic then_comp;
    resp_t resp;
    resp_err_e resp_err;
    flow_ctx_t ctx;
    logic direct;
    logic dmt;
    logic dwt;
    logic exp_monitor;
    logic exp_alu;
    logic monitor_valid;
    monitor_op_e monitor_op;
    logic alu_valid;
    logic comp_now;
    logic to_stash;
  } flow_dec_t;

  // Decision taken in S4, acted on in S5 and S6
  typedef struct packed {
    logic go;
    logic snp_valid;
    snp_cmd_t snp;
    logic mem_rd;
    logic mem_wr;
    logic mem_full;
    logic mem_fenced;  // partial memory write in a fenced set
    logic take_entry;
    logic take_victim;
    vb_alloc_t victim;
    logic take_slc_line;  // data-buffer line for an SLC write-back
    logic slc_wr_mem;  // memory write of an SLC line, data from a VICTIM command
    line_addr_t slc_wb_addr;
    logic mem_direct;  // DMT read or DWT write, for the requester named in the pass
    logic take_operand;  // second data-buffer line, the atomic's operand
    logic monitor_valid;
    monitor_req_t monitor;
    logic alu_valid;
    alu_cmd_t alu;
    logic [1:0] cmd_count;
    slc_dcmd_t [1:0] cmd;  // command 0 leaves first
    logic slc_alloc;  // S5 turns the commands and the SLC row update into an allocation
    way_t alloc_way;
    logic alloc_dirty;
    line_addr_t alloc_addr;
    logic [GRANS_PER_LINE-1:0] alloc_poison;
    pass_out_t out;  // outcome of a pass cancelled or replayed
    pass_out_t taken;  // outcome of a pass that goes
  } act_t;

  // Array updates decided in S4 and built into rows in S5. The stash unit's last
  // change to the SF entry is made in S5, off the decision table.
  typedef enum logic [1:0] {
    ENTRY_TABLE,  // the decision table's entry
    ENTRY_ADDED,  // the table's entry with the stash target added
    ENTRY_STASH  // an entry the stash unit builds without the table
  } entry_pick_e;

  typedef struct packed {
    logic sf_fix;
    way_mask_t sf_ways;
    sf_entry_t sf_entry;  // the table's entry
    entry_pick_e sf_pick;
    sf_entry_t sf_stash_entry;
    rnf_vec_t sf_target_bit;
    sf_entry_t [WAYS-1:0] sf_row;
    logic degrade;
    logic sfp_fix;
    logic sfp_touch;
    way_t sfp_way;
    logic [PLRU_W-1:0] sfp_tree;
    logic sfp_double;
    logic slcp_wr;
    logic [PLRU_W-1:0] slcp_tree;
    logic slcp_double;
    logic slcp_touch;
    way_t slcp_way;
    logic [1:0] plru_ce;  // corrected pLRU entries, one per array
    logic slc_fix;
    logic slc_way_valid;
    way_t slc_way;
    slc_tag_entry_t slc_entry;
    slc_tag_entry_t slc_alloc_entry;
    slc_tag_entry_t [WAYS-1:0] slc_row;
  } upd_t;

  // Array writes made in S6
  typedef struct packed {
    logic sf_wr;
    sf_entry_t [WAYS-1:0] sf_row;
    logic degrade;
    logic sfp_wr;
    logic [PLRU_W-1:0] sfp_tree;
    logic sfp_double;
    logic slcp_wr;
    logic [PLRU_W-1:0] slcp_tree;
    logic slcp_double;
    logic [1:0] plru_ce;  // corrected pLRU entries, one per array
    logic slc_wr;
    slc_tag_entry_t [WAYS-1:0] slc_row;
  } wr_t;

  // Opcode that the decision table sees for a stash request, the plain request it extends
  function automatic req_op_e table_opcode(input req_op_e op);
    case (op)
      REQ_WRITE_UNIQUE_FULL_STASH: return REQ_WRITE_UNIQUE_FULL;
      REQ_WRITE_UNIQUE_PTL_STASH: return REQ_WRITE_UNIQUE_PTL;
      REQ_STASH_ONCE_SHARED: return REQ_READ_SHARED;
      REQ_STASH_ONCE_UNIQUE: return REQ_READ_UNIQUE;
      default: return op;
    endcase
  endfunction

  // Lowest set bit of a way mask
  function automatic way_t first_way(input way_mask_t mask);
    way_t way;
    way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (mask[w]) way = way_t'(w);
    end
    return way;
  endfunction

  // Lowest live victim entry of a match mask
  function automatic vb_id_t first_vb(input logic [VB_ENTRIES-1:0] mask);
    vb_id_t idx;
    idx = '0;
    for (int v = VB_ENTRIES - 1; v >= 0; v--) begin
      if (mask[v]) idx = vb_id_t'(v);
    end
    return idx;
  endfunction

  // Build an entry from a presence vector and an optional owner
  function automatic sf_entry_t shape(input rnf_vec_t holders, input logic owned,
                                      input rnf_idx_t owner, input rnf_vec_t owner_vec,
                                      input logic [SF_TAG_W-1:0] tag);
    sf_entry_t entry;
    entry = '0;
    if (holders != '0) begin
      entry.tag = tag;
      entry.presence = holders;
      if (owned && ((holders & owner_vec) != '0)) begin
        entry.owner = owner;
        entry.state = (holders == owner_vec) ? SF_UNIQUE : SF_OWNED;
      end else begin
        entry.state = SF_SHARED;
      end
    end
    return entry;
  endfunction

  // Add a holder to an entry without changing its owner
  function automatic sf_entry_t add_holder(input sf_entry_t entry, input rnf_vec_t holder,
                                           input logic [SF_TAG_W-1:0] tag);
    sf_entry_t added;
    added = entry;
    added.tag = tag;
    added.presence = entry.presence | holder;
    if (entry.state == SF_INVALID) begin
      added.state = SF_SHARED;
      added.owner = '0;
    end else if (entry.state == SF_UNIQUE && (entry.presence & holder) == '0) begin
      added.state = SF_OWNED;
    end
    return added;
  endfunction

  // Lowest set bit, as an index, by a tree of (found, index) pairs so the depth is log2
  function automatic rnf_idx_t first_rnf(input rnf_vec_t vec);
    logic [NUM_RNF-1:0] found;
    rnf_idx_t index[NUM_RNF];
    found = vec;
    for (int i = 0; i < NUM_RNF; i++) begin
      index[i] = rnf_idx_t'(i);
    end
    for (int span = 1; span < NUM_RNF; span = span * 2) begin
      for (int i = 0; i + span < NUM_RNF; i += 2 * span) begin
        if (!found[i]) index[i] = index[i+span];
        found[i] = found[i] || found[i+span];
      end
    end
    return index[0];
  endfunction

  // More than one bit set, as a tree of (any, more) pairs
  function automatic logic more_than_one(input rnf_vec_t vec);
    logic [NUM_RNF-1:0] any;
    logic [NUM_RNF-1:0] more;
    any  = vec;
    more = '0;
    for (int span = 1; span < NUM_RNF; span = span * 2) begin
      for (int i = 0; i + span < NUM_RNF; i += 2 * span) begin
        more[i] = more[i] || more[i+span] || (any[i] && any[i+span]);
        any[i]  = any[i] || any[i+span];
      end
    end
    return more[0];
  endfunction

  // Opcode as one bit per opcode value
  function automatic op_hot_t op_hot(input req_op_e op);
    op_hot_t hot;
    hot = '0;
    for (int k = 0; k < REQ_OPS; k++) begin
      hot[k] = (op == req_op_e'(k));
    end
    return hot;
  endfunction

endpackage
