// Snoop response gather and merge

module ehn_snoop_gather
  import ehn_pkg::*;
#(
    parameter int PORTS = 2,
    parameter bit UDP   = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input node_id_t i_rnf_base,
    input node_id_t [NUM_RNF-1:0] i_rnf_node,
    input logic [PORTS-1:0] i_open_valid,
    input owner_t [PORTS-1:0] i_open_owner,
    input rnf_vec_t [PORTS-1:0] i_open_targets,
    input snp_op_e [PORTS-1:0] i_open_opcode,
    input logic [PORTS-1:0] i_open_ret_valid,
    input logic [PORTS-1:0] i_open_ret_all,
    input rnf_idx_t [PORTS-1:0] i_open_ret_rn,
    input logic i_rsp_valid,
    input rsp_flit_t i_rsp,
    input logic i_dat_evt_valid,
    input db_evt_t i_dat_evt,
    input db_evt_t i_dat_chk,
    output logic o_dat_chk_legal,
    input logic i_abort_valid,
    input owner_t i_abort_owner,
    input logic i_close_valid,
    input owner_t i_close_owner,
    output logic o_done_valid,
    output snp_done_t o_done,
    output logic o_rsp_err,
    output rsp_flit_t o_rsp_err_flit,
    output logic o_dat_err,
    output logic o_busy
);

  localparam int COUNT_W = $clog2(NUM_RNF + 1);
  localparam int PICK_GROUP = 16;
  localparam int PICK_GROUPS = (OWNERS + PICK_GROUP - 1) / PICK_GROUP;
  localparam int PICK_GROUP_W = $clog2(PICK_GROUP);
  localparam int PICK_GROUPS_W = (PICK_GROUPS > 1) ? $clog2(PICK_GROUPS) : 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [OWNERS-1:0] owner_mask_t;
  typedef logic [1:0] rank_t;

  // Rank of a data message as the source to report: passed dirty data first,
  // then a copy kept in SD or UC/UD, then any other
  localparam rank_t RANK_NONE = 2'd0;
  localparam rank_t RANK_CLEAN = 2'd1;
  localparam rank_t RANK_KEPT = 2'd2;
  localparam rank_t RANK_DIRTY = 2'd3;

  // Snoop kinds of the table of legal responses
  localparam int KIND_W = 16;

  typedef enum logic [3:0] {
    KIND_NONE          = 4'd0,
    KIND_ONCE          = 4'd1,
    KIND_CLEAN         = 4'd2,
    KIND_SHARED        = 4'd3,
    KIND_UNIQUE        = 4'd4,
    KIND_CLEAN_INVALID = 4'd5,
    KIND_CLEAN_SHARED  = 4'd6,
    KIND_MAKE_INVALID  = 4'd7,
    KIND_STASH         = 4'd8
  } snp_kind_e;

  // A forwarding snoop has the kind of its plain snoop and the forward flag
  function automatic snp_kind_e kind_of(input snp_op_e opcode);
    case (opcode)
      SNP_ONCE, SNP_ONCE_FWD: return KIND_ONCE;
      SNP_CLEAN, SNP_CLEAN_FWD: return KIND_CLEAN;
      SNP_SHARED, SNP_NOT_SHARED_DIRTY, SNP_SHARED_FWD, SNP_NOT_SHARED_DIRTY_FWD:
      return KIND_SHARED;
      SNP_UNIQUE, SNP_UNIQUE_FWD: return KIND_UNIQUE;
      SNP_CLEAN_INVALID: return KIND_CLEAN_INVALID;
      SNP_CLEAN_SHARED: return KIND_CLEAN_SHARED;
      SNP_MAKE_INVALID: return KIND_MAKE_INVALID;
      SNP_UNIQUE_STASH, SNP_STASH_SHARED, SNP_STASH_UNIQUE: return KIND_STASH;
      default: return KIND_NONE;
    endcase
  endfunction

  function automatic logic fwd_of(input snp_op_e opcode);
    return opcode inside {SNP_ONCE_FWD, SNP_CLEAN_FWD, SNP_SHARED_FWD, SNP_NOT_SHARED_DIRTY_FWD,
                          SNP_UNIQUE_FWD};
  endfunction

  // Legal SnpResp states. Only SnpCleanShared and the stash snoops let a holder
  // keep a copy without data. A stash target reports its own state, and may ask
  // for the line only when it does not hold it. No other answer may ask.
  function automatic logic rsp_legal(input snp_kind_e kind, input resp_t resp, input logic pull);
    case (kind)
      KIND_ONCE, KIND_CLEAN, KIND_SHARED, KIND_UNIQUE, KIND_CLEAN_INVALID, KIND_MAKE_INVALID:
      return !pull && (resp == RESP_I);
      KIND_CLEAN_SHARED: return !pull && (resp inside {RESP_I, RESP_SC, RESP_UC});
      KIND_STASH:
      return pull ? (resp == RESP_I) : (resp inside {RESP_I, RESP_SC, RESP_UC, RESP_SD});
      default: return 1'b0;
    endcase
  endfunction

  // Legal SnpRespFwded pairs of the owner's final state and the forwarded state
  function automatic logic fwded_legal(input snp_kind_e kind, input resp_t resp, input resp_t fwd);
    case (kind)
      KIND_ONCE: return (fwd == RESP_I) && (resp inside {RESP_UC, RESP_SC, RESP_SD});
      KIND_CLEAN: return (fwd == RESP_SC) && (resp inside {RESP_SD, RESP_SC, RESP_I});
      KIND_SHARED:
      return ((fwd == RESP_SC) && (resp inside {RESP_SD, RESP_SC, RESP_I})) ||
          ((resp == RESP_I) && (fwd inside {RESP_UD_PD, RESP_UC}));
      KIND_UNIQUE: return (resp == RESP_I) && (fwd inside {RESP_UC, RESP_UD_PD});
      default: return 1'b0;
    endcase
  endfunction

  // Legal SnpRespData states. A target not asked for data may only pass dirty
  // data where every dirty holder must.
  function automatic logic data_legal(input snp_kind_e kind, input logic asked, input resp_t resp);
    case (kind)
      KIND_ONCE: return asked && (resp inside {RESP_UC, RESP_SC, RESP_SD});
      KIND_CLEAN: return asked && (resp inside {RESP_SD, RESP_SC, RESP_I});
      KIND_SHARED: return asked && (resp inside {RESP_SD, RESP_SC, RESP_I, RESP_I_PD});
      KIND_UNIQUE: return asked && (resp inside {RESP_I, RESP_I_PD});
      KIND_CLEAN_INVALID: return resp == RESP_I_PD;
      KIND_CLEAN_SHARED: return resp inside {RESP_UD_PD, RESP_SC_PD};
      default: return 1'b0;
    endcase
  endfunction

  // Legal SnpRespDataPtl states, from an owner in UDP. It keeps its partial
  // line only for SnpOnce, and otherwise passes it dirty and invalidates. It
  // never forwards, so a forwarding snoop takes the answer of its plain kind.
  function automatic logic ptl_legal(input snp_kind_e kind, input logic asked, input resp_t resp);
    case (kind)
      KIND_ONCE: return asked && (resp == RESP_UC);
      KIND_CLEAN, KIND_SHARED, KIND_UNIQUE: return asked && (resp == RESP_I_PD);
      KIND_CLEAN_INVALID, KIND_CLEAN_SHARED: return resp == RESP_I_PD;
      default: return 1'b0;
    endcase
  endfunction

  // Worse of two RespErr values
  function automatic resp_err_e worst(input resp_err_e a, input resp_err_e b);
    return (b > a) ? b : a;
  endfunction

  // Match a source ID against every caching requester's node ID. The node IDs
  // are distinct, so at most one bit is set.
  function automatic rnf_vec_t sender_bits(input node_id_t src_id,
                                           input node_id_t [NUM_RNF-1:0] node);
    rnf_vec_t bits;
    for (int k = 0; k < NUM_RNF; k++) begin
      bits[k] = (src_id == node[k]);
    end
    return bits;
  endfunction

  // Encode a one-hot sender as its index, zero when no caching requester sent
  function automatic rnf_idx_t sender_index(input rnf_vec_t bits);
    rnf_idx_t index;
    index = '0;
    for (int k = 0; k < NUM_RNF; k++) begin
      index = index | (RNF_IDX_W'(k) & {RNF_IDX_W{bits[k]}});
    end
    return index;
  endfunction

  // Targets of a command, summed as a tree
  function automatic count_t popcount(input rnf_vec_t vec);
    logic [7:0][2:0] nibble;
    logic [3:0][3:0] pair;
    logic [1:0][4:0] quad;
    for (int n = 0; n < 8; n++) begin
      nibble[n] = 3'(vec[4*n]) + 3'(vec[4*n+1]) + 3'(vec[4*n+2]) + 3'(vec[4*n+3]);
    end
    for (int n = 0; n < 4; n++) begin
      pair[n] = 4'(nibble[2*n]) + 4'(nibble[2*n+1]);
    end
    for (int n = 0; n < 2; n++) begin
      quad[n] = 5'(pair[2*n]) + 5'(pair[2*n+1]);
    end
    return count_t'(quad[0]) + count_t'(quad[1]);
  endfunction

  // Gather state per owner
  owner_mask_t open_r;
  owner_mask_t open_nxt;
  owner_mask_t complete_r;
  owner_mask_t complete_nxt;
  rnf_vec_t [OWNERS-1:0] pending_r;
  rnf_vec_t [OWNERS-1:0] pending_nxt;
  // Targets with one beat of snoop data taken
  rnf_vec_t [OWNERS-1:0] half_r;
  rnf_vec_t [OWNERS-1:0] half_nxt;
  count_t [OWNERS-1:0] count_r;
  count_t [OWNERS-1:0] count_nxt;
  rnf_vec_t [OWNERS-1:0] kept_r;
  rnf_vec_t [OWNERS-1:0] kept_nxt;
  owner_mask_t sd_kept_r;
  owner_mask_t sd_kept_nxt;
  rnf_idx_t [OWNERS-1:0] sd_owner_r;
  rnf_idx_t [OWNERS-1:0] sd_owner_nxt;
  owner_mask_t got_data_r;
  owner_mask_t got_data_nxt;
  owner_mask_t data_pd_r;
  owner_mask_t data_pd_nxt;
  rnf_idx_t [OWNERS-1:0] data_src_r;
  rnf_idx_t [OWNERS-1:0] data_src_nxt;
  rank_t [OWNERS-1:0] data_rank_r;
  rank_t [OWNERS-1:0] data_rank_nxt;
  resp_t [OWNERS-1:0] data_resp_r;
  resp_t [OWNERS-1:0] data_resp_nxt;
  resp_err_e [OWNERS-1:0] resp_err_r;
  resp_err_e [OWNERS-1:0] resp_err_nxt;
  owner_mask_t fwded_r;
  owner_mask_t fwded_nxt;
  owner_mask_t data_ptl_r;
  owner_mask_t data_ptl_nxt;
  resp_t [OWNERS-1:0] fwd_state_r;
  resp_t [OWNERS-1:0] fwd_state_nxt;
  owner_mask_t data_pull_r;
  owner_mask_t data_pull_nxt;

  // Snoop kind and data target per owner, written when the gather opens
  snp_kind_e [OWNERS-1:0] kind_r;
  owner_mask_t fwd_r;
  owner_mask_t ret_valid_r;
  owner_mask_t ret_all_r;
  rnf_idx_t [OWNERS-1:0] ret_rn_r;

  // Inbound decode
  logic rsp_snoop;
  logic rsp_fwded;
  logic [1:0][KIND_W-1:0] rsp_legal_kind;
  node_id_t rsp_offset;
  logic rsp_from_rnf;
  rnf_idx_t rsp_src;
  logic rsp_snoop_r;
  rsp_flit_t rsp_r;
  owner_mask_t rsp_owner_r;
  rnf_idx_t rsp_src_r;
  rnf_vec_t rsp_src_bit_r;
  logic [1:0] rsp_state;
  logic dat_snoop;
  logic dat_full;
  logic dat_ptl;
  logic [1:0] dat_state;
  logic dat_from_rnf;
  rnf_idx_t dat_src;
  rnf_vec_t dat_src_bit;
  rank_t dat_rank;
  logic dat_same_rsp;
  owner_mask_t dat_owner_hit;
  logic dat_fwd;
  snp_kind_e dat_kind;
  logic dat_ret_valid;
  logic dat_ret_all;
  rnf_idx_t dat_ret_rn;
  logic dat_asked;
  logic dat_legal;
  owner_mask_t dat_pending;
  owner_mask_t dat_half;
  owner_mask_t dat_take;
  owner_mask_t rsp_hit;
  owner_mask_t dat_beat_hit;
  owner_mask_t dat_msg_hit;
  owner_mask_t live;
  owner_mask_t count_one;
  owner_mask_t count_two;
  count_t [OWNERS-1:0] count_less_one;
  count_t [OWNERS-1:0] count_less_two;
  count_t [OWNERS-1:0] count_after_rsp;
  count_t [OWNERS-1:0] count_after_both;
  owner_mask_t complete_after_rsp;
  owner_mask_t complete_after_both;

  logic unused_fields;

  // Completion pick
  logic pick_valid;
  owner_t pick;
  owner_mask_t pick_onehot;
  owner_mask_t kill;
  logic pick_fwded;
  resp_t pick_fwd_state;
  logic pick_data_ptl;
  logic pick_data_pull;
  rnf_vec_t pick_kept;
  logic pick_sd_kept;
  rnf_idx_t pick_sd_owner;
  logic pick_got_data;
  logic pick_data_pd;
  rnf_idx_t pick_data_src;
  resp_t pick_data_resp;
  logic [1:0] pick_resp_err;
  logic done_valid_r;
  snp_done_t done_r;

  assign rsp_snoop = i_rsp_valid && (i_rsp.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED});
  assign rsp_fwded = (i_rsp.opcode == RSP_SNP_RESP_FWDED);

  // Judge the response once for every snoop kind, plain and forwarding, so
  // that each gather only selects its own verdict. A forwarding snoop takes
  // SnpRespFwded by its table, or SnpResp I when the owner did not forward.
  always_comb begin
    for (int k = 0; k < KIND_W; k++) begin
      rsp_legal_kind[0][k] = !rsp_fwded && rsp_legal(snp_kind_e'(k), i_rsp.resp, i_rsp.data_pull);
      rsp_legal_kind[1][k] = !i_rsp.data_pull &&
          (rsp_fwded ?
           fwded_legal(snp_kind_e'(k), i_rsp.resp, i_rsp.fwd_state) : (i_rsp.resp == RESP_I) &&
           (snp_kind_e'(k) inside {KIND_ONCE, KIND_CLEAN, KIND_SHARED, KIND_UNIQUE}));
    end
  end
  assign rsp_offset = i_rsp.src_id - i_rnf_base;
  assign rsp_from_rnf = (rsp_offset < NODE_ID_W'(NUM_RNF));
  assign rsp_src = RNF_IDX_W'(rsp_offset);

  // Register the decoded response, so the match against every gather starts
  // from flops. The owner and the responder are kept one-hot, and the owner
  // must be live both when the response arrives and when it is counted. A
  // response that the owner's snoop does not allow matches no gather.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_snoop_r <= 1'b0;
    end else begin
      rsp_snoop_r <= rsp_snoop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_snoop) begin
      rsp_r <= i_rsp;
      for (int o = 0; o < OWNERS; o++) begin
        rsp_owner_r[o] <= rsp_from_rnf && (i_rsp.txn_id == TXN_ID_W'(o)) && live[o] &&
            rsp_legal_kind[fwd_r[o]][kind_r[o]];
      end
      rsp_src_r <= rsp_src;
      rsp_src_bit_r <= rnf_vec_t'(1) << rsp_src;
    end
  end

  assign rsp_state = rsp_r.resp[1:0];
  // SnpRespDataFwded is in no table of legal answers, so it is only logged
  assign dat_snoop = i_dat_evt_valid && (i_dat_evt.opcode inside {
      DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL, DAT_SNP_RESP_DATA_FWDED});
  assign dat_full = (i_dat_evt.opcode == DAT_SNP_RESP_DATA);
  assign dat_ptl = (i_dat_evt.opcode == DAT_SNP_RESP_DATA_PTL);
  assign dat_state = i_dat_evt.resp[1:0];

  // Name the sender of snoop data from the source ID that the data buffer
  // passes on. Both the index and the compares come from the one-hot match
  // with the node IDs, so no subtract sits in front of the gathers.
  assign dat_src_bit = sender_bits(i_dat_evt.src_id, i_rnf_node);
  assign dat_from_rnf = (dat_src_bit != '0);
  assign dat_src = sender_index(dat_src_bit);
  assign dat_rank = i_dat_evt.resp[2] ? RANK_DIRTY : dat_state[1] ? RANK_KEPT : RANK_CLEAN;
  assign dat_same_rsp = rsp_snoop_r && ((rsp_src_bit_r & dat_src_bit) != '0);
  assign unused_fields = ^{i_rsp, i_dat_evt, i_dat_chk};

  // Match responses to open gathers. Every target answers once, and only a
  // pending target may answer.
  always_comb begin
    for (int o = 0; o < OWNERS; o++) begin
      count_one[o] = (count_r[o] == count_t'(1));
      count_two[o] = (count_r[o] == count_t'(2));
      count_less_one[o] = count_r[o] - count_t'(1);
      count_less_two[o] = count_r[o] - count_t'(2);
      live[o] = open_r[o] && !complete_r[o];
      rsp_hit[o] = rsp_snoop_r && rsp_owner_r[o] && live[o] &&
                   ((pending_r[o] & rsp_src_bit_r) != '0);
    end
  end

  // Only the data's own owner can take it, so its snoop kind and data target
  // are selected one-hot and judged once, leaving a single verdict to fan out
  // to the gathers.
  always_comb begin
    dat_fwd = 1'b0;
    dat_kind = KIND_NONE;
    dat_ret_valid = 1'b0;
    dat_ret_all = 1'b0;
    dat_ret_rn = '0;
    for (int o = 0; o < OWNERS; o++) begin
      dat_owner_hit[o] = (i_dat_evt.owner == OWNER_W'(o));
      dat_fwd = dat_fwd | (fwd_r[o] & dat_owner_hit[o]);
      dat_kind = snp_kind_e'(dat_kind | (kind_r[o] & {4{dat_owner_hit[o]}}));
      dat_ret_valid = dat_ret_valid | (ret_valid_r[o] & dat_owner_hit[o]);
      dat_ret_all = dat_ret_all | (ret_all_r[o] & dat_owner_hit[o]);
      dat_ret_rn = dat_ret_rn | (ret_rn_r[o] & {RNF_IDX_W{dat_owner_hit[o]}});
    end
  end

  assign dat_asked = dat_ret_valid && (dat_ret_all || dat_src_bit[dat_ret_rn]);
  assign dat_legal = dat_snoop && dat_from_rnf && (dat_ptl ? (UDP && ptl_legal(
      dat_kind, dat_asked, i_dat_evt.resp
  )) : dat_full && !dat_fwd && data_legal(
      dat_kind, dat_asked, i_dat_evt.resp
  ));

  // Snoop data is paired per sender, whatever the order of the two beats and
  // however the beats of several senders interleave, and the message counts on
  // the second beat of its sender, whose data_id is not checked. A beat of a
  // sender whose SnpResp is taken in the same cycle is dropped, so that a
  // target is never counted twice.
  always_comb begin
    for (int o = 0; o < OWNERS; o++) begin
      dat_pending[o] = (pending_r[o] & dat_src_bit) != '0;
      dat_half[o] = (half_r[o] & dat_src_bit) != '0;
      dat_take[o] = dat_owner_hit[o] && live[o] && dat_pending[o] &&
                    !(dat_same_rsp && rsp_owner_r[o]);
      dat_beat_hit[o] = dat_take[o] && dat_legal;
      dat_msg_hit[o] = dat_beat_hit[o] && dat_half[o];
    end
  end

  // Judge snoop data before the data buffer writes it, so that data which the
  // gather will drop never reaches the owner's line. The verdict needs the
  // gather open and the sender pending when the data arrives, as the count does.
  rnf_vec_t chk_src_bit;
  logic chk_from_rnf;
  logic chk_full;
  logic chk_ptl;
  logic chk_live;
  rnf_vec_t chk_pending_vec;
  logic chk_pending;
  logic chk_fwd;
  snp_kind_e chk_kind;
  logic chk_hit;
  logic chk_ret_valid;
  logic chk_ret_all;
  rnf_idx_t chk_ret_rn;
  logic chk_asked;

  assign chk_src_bit = sender_bits(i_dat_chk.src_id, i_rnf_node);
  assign chk_from_rnf = (chk_src_bit != '0);

  assign chk_full = (i_dat_chk.opcode == DAT_SNP_RESP_DATA);
  assign chk_ptl = (i_dat_chk.opcode == DAT_SNP_RESP_DATA_PTL);

  // Select the owner's fields one-hot, with no priority between owners
  always_comb begin
    chk_hit = 1'b0;
    chk_live = 1'b0;
    chk_fwd = 1'b0;
    chk_kind = KIND_NONE;
    chk_ret_valid = 1'b0;
    chk_ret_all = 1'b0;
    chk_ret_rn = '0;
    chk_pending_vec = '0;
    for (int o = 0; o < OWNERS; o++) begin
      chk_hit = (i_dat_chk.owner == OWNER_W'(o));
      chk_live = chk_live | (live[o] & chk_hit);
      chk_fwd = chk_fwd | (fwd_r[o] & chk_hit);
      chk_kind = snp_kind_e'(chk_kind | (kind_r[o] & {4{chk_hit}}));
      chk_ret_valid = chk_ret_valid | (ret_valid_r[o] & chk_hit);
      chk_ret_all = chk_ret_all | (ret_all_r[o] & chk_hit);
      chk_ret_rn = chk_ret_rn | (ret_rn_r[o] & {RNF_IDX_W{chk_hit}});
      chk_pending_vec = chk_pending_vec | (pending_r[o] & {NUM_RNF{chk_hit}});
    end
  end

  assign chk_asked = chk_ret_valid && (chk_ret_all || chk_src_bit[chk_ret_rn]);
  assign chk_pending = (chk_pending_vec & chk_src_bit) != '0;

  assign o_dat_chk_legal = chk_from_rnf && chk_live && chk_pending && (chk_ptl ? (UDP && ptl_legal(
      chk_kind, chk_asked, i_dat_chk.resp
  )) : chk_full && !chk_fwd && data_legal(
      chk_kind, chk_asked, i_dat_chk.resp
  ));

  assign o_rsp_err = rsp_snoop_r && !(|rsp_hit);
  assign o_rsp_err_flit = rsp_r;
  // Reduce the owners before the late verdict joins, to keep it off the OR
  assign o_dat_err = dat_snoop && !(dat_legal && (|dat_take));

  // Pick one completed gather per cycle, round-robin in two levels: among the
  // groups of 16 owners, and within the picked group. A single arbiter over
  // all owners missed the clock in its priority update.
  logic [PICK_GROUPS*PICK_GROUP-1:0] complete_padded;
  logic [PICK_GROUPS-1:0][PICK_GROUP-1:0] group_req;
  logic [PICK_GROUPS-1:0][PICK_GROUP-1:0] group_grant;
  logic [PICK_GROUPS-1:0][PICK_GROUP_W-1:0] group_idx;
  logic [PICK_GROUPS-1:0] group_valid;
  logic [PICK_GROUPS-1:0] top_grant;
  logic [PICK_GROUPS_W-1:0] top_idx;
  logic [PICK_GROUPS*PICK_GROUP-1:0] pick_padded;
  logic [PICK_GROUP_W-1:0] pick_low;

  assign complete_padded = (PICK_GROUPS * PICK_GROUP)'(complete_r);
  assign group_req = complete_padded;

  for (genvar g = 0; g < PICK_GROUPS; g++) begin : g_pick
    ehn_rr_arb #(
        .N(PICK_GROUP)
    ) u_pick_group (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (group_req[g]),
        .i_advance  (top_grant[g]),
        .o_valid    (group_valid[g]),
        .o_grant    (group_grant[g]),
        .o_grant_idx(group_idx[g])
    );

    assign pick_padded[g*PICK_GROUP+:PICK_GROUP] = group_grant[g] & {PICK_GROUP{top_grant[g]}};
  end

  ehn_rr_arb #(
      .N(PICK_GROUPS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (group_valid),
      .i_advance  (1'b1),
      .o_valid    (pick_valid),
      .o_grant    (top_grant),
      .o_grant_idx(top_idx)
  );

  assign pick_onehot = pick_padded[OWNERS-1:0];
  // Select the picked group's index with the one-hot group grant
  always_comb begin
    pick_low = '0;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      pick_low = pick_low | (group_idx[g] & {PICK_GROUP_W{top_grant[g]}});
    end
  end

  assign pick = OWNER_W'({top_idx, pick_low});

  // Decode the aborted and closed owners, so that a gather closed in the
  // cycle of its pick is matched one-hot and sends no result
  always_comb begin
    kill = '0;
    if (i_abort_valid && 32'(i_abort_owner) < OWNERS) begin
      kill[i_abort_owner] = 1'b1;
    end
    if (i_close_valid && 32'(i_close_owner) < OWNERS) begin
      kill[i_close_owner] = 1'b1;
    end
  end

  always_comb begin
    pick_kept = '0;
    pick_sd_kept = 1'b0;
    pick_sd_owner = '0;
    pick_got_data = 1'b0;
    pick_data_pd = 1'b0;
    pick_data_src = '0;
    pick_data_resp = '0;
    pick_resp_err = '0;
    pick_fwded = 1'b0;
    pick_fwd_state = '0;
    pick_data_ptl = 1'b0;
    pick_data_pull = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (pick_onehot[o]) begin
        pick_fwded = pick_fwded | fwded_r[o];
        pick_data_ptl = pick_data_ptl | data_ptl_r[o];
        pick_data_pull = pick_data_pull | data_pull_r[o];
        pick_fwd_state = pick_fwd_state | fwd_state_r[o];
        pick_kept = pick_kept | kept_r[o];
        pick_sd_kept = pick_sd_kept | sd_kept_r[o];
        pick_sd_owner = pick_sd_owner | sd_owner_r[o];
        pick_got_data = pick_got_data | got_data_r[o];
        pick_data_pd = pick_data_pd | data_pd_r[o];
        pick_data_src = pick_data_src | data_src_r[o];
        pick_data_resp = pick_data_resp | data_resp_r[o];
        pick_resp_err = pick_resp_err | resp_err_r[o];
      end
    end
  end

  // Per-owner updates
  always_comb begin
    open_nxt = open_r;
    complete_nxt = complete_r;
    pending_nxt = pending_r;
    half_nxt = half_r;
    count_nxt = count_r;
    kept_nxt = kept_r;
    sd_kept_nxt = sd_kept_r;
    sd_owner_nxt = sd_owner_r;
    got_data_nxt = got_data_r;
    data_pd_nxt = data_pd_r;
    data_src_nxt = data_src_r;
    data_rank_nxt = data_rank_r;
    data_resp_nxt = data_resp_r;
    resp_err_nxt = resp_err_r;
    fwded_nxt = fwded_r;
    fwd_state_nxt = fwd_state_r;
    data_ptl_nxt = data_ptl_r;
    data_pull_nxt = data_pull_r;

    for (int o = 0; o < OWNERS; o++) begin
      // Snoop response without data. SnpRespFwded also gives the state that
      // the owner forwarded to the requester.
      if (rsp_hit[o]) begin
        pending_nxt[o] = pending_r[o] & ~rsp_src_bit_r;
        if (rsp_r.opcode == RSP_SNP_RESP_FWDED) begin
          fwded_nxt[o] = 1'b1;
          fwd_state_nxt[o] = rsp_r.fwd_state;
        end
        if (rsp_r.data_pull) begin
          data_pull_nxt[o] = 1'b1;
        end
        if (rsp_state != RESP_I[1:0]) begin
          kept_nxt[o] = kept_r[o] | rsp_src_bit_r;
        end
        if (rsp_state == RESP_SD[1:0]) begin
          sd_kept_nxt[o]  = 1'b1;
          sd_owner_nxt[o] = rsp_src_r;
        end
        resp_err_nxt[o] = worst(resp_err_nxt[o], rsp_r.resp_err);
      end

      // Snoop data, counted on the second beat of its sender
      if (dat_beat_hit[o]) begin
        half_nxt[o] = half_r[o] | dat_src_bit;
        resp_err_nxt[o] = worst(resp_err_nxt[o], i_dat_evt.resp_err);
      end
      if (dat_msg_hit[o]) begin
        pending_nxt[o] = pending_nxt[o] & ~dat_src_bit;
        if (dat_state != RESP_I[1:0]) begin
          kept_nxt[o] = kept_nxt[o] | dat_src_bit;
        end
        if (dat_state == RESP_SD[1:0]) begin
          sd_kept_nxt[o]  = 1'b1;
          sd_owner_nxt[o] = dat_src;
        end
        if (dat_rank > data_rank_r[o]) begin
          data_rank_nxt[o] = dat_rank;
          data_src_nxt[o]  = dat_src;
          data_resp_nxt[o] = i_dat_evt.resp;
          data_ptl_nxt[o]  = dat_ptl;
        end
        got_data_nxt[o] = 1'b1;
        data_pd_nxt[o]  = data_pd_r[o] || i_dat_evt.resp[2];
      end

      // Count down. The response is applied first and the data message last,
      // because the data hit arrives late. Its step is an AND-OR of the two
      // candidates, so that synthesis cannot merge the subtractions into one
      // with the hit on its operand.
      count_after_rsp[o] = rsp_hit[o] ? count_less_one[o] : count_r[o];
      count_after_both[o] = rsp_hit[o] ? count_less_two[o] : count_less_one[o];
      complete_after_rsp[o] = rsp_hit[o] && count_one[o];
      complete_after_both[o] = rsp_hit[o] ? count_two[o] : count_one[o];
      count_nxt[o] = (count_after_both[o] & {COUNT_W{dat_msg_hit[o]}}) |
                     (count_after_rsp[o] & {COUNT_W{!dat_msg_hit[o]}});
      complete_nxt[o] = complete_nxt[o] ||
          (dat_msg_hit[o] ? complete_after_both[o] : complete_after_rsp[o]);

      // Close the gather whose result leaves
      if (pick_onehot[o]) begin
        open_nxt[o] = 1'b0;
        complete_nxt[o] = 1'b0;
      end

      // Open on command. A command with no target completes at once.
      for (int p = 0; p < PORTS; p++) begin
        if (i_open_valid[p] && i_open_owner[p] == OWNER_W'(o)) begin
          open_nxt[o] = 1'b1;
          complete_nxt[o] = (i_open_targets[p] == '0);
          pending_nxt[o] = i_open_targets[p];
          half_nxt[o] = '0;
          count_nxt[o] = popcount(i_open_targets[p]);
          kept_nxt[o] = '0;
          sd_kept_nxt[o] = 1'b0;
          sd_owner_nxt[o] = '0;
          got_data_nxt[o] = 1'b0;
          data_pd_nxt[o] = 1'b0;
          data_src_nxt[o] = '0;
          data_rank_nxt[o] = RANK_NONE;
          data_resp_nxt[o] = RESP_I;
          resp_err_nxt[o] = RESP_ERR_OK;
          fwded_nxt[o] = 1'b0;
          fwd_state_nxt[o] = RESP_I;
          data_ptl_nxt[o] = 1'b0;
          data_pull_nxt[o] = 1'b0;
        end
      end

      // Close an aborted gather, so later responses to it are logged and dropped
      if ((i_abort_valid && i_abort_owner == OWNER_W'(o)) ||
          (i_close_valid && i_close_owner == OWNER_W'(o))) begin
        open_nxt[o] = 1'b0;
        complete_nxt[o] = 1'b0;
      end
    end
  end

  // Reset only the open and complete flags, as the rest is written when a gather opens
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      complete_r <= '0;
    end else begin
      open_r <= open_nxt;
      complete_r <= complete_nxt;
    end
  end

  // Keep the snoop kind and data target of each gather that opens
  always_ff @(posedge i_clk) begin
    for (int o = 0; o < OWNERS; o++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (i_open_valid[p] && i_open_owner[p] == OWNER_W'(o)) begin
          kind_r[o] <= kind_of(i_open_opcode[p]);
          fwd_r[o] <= fwd_of(i_open_opcode[p]);
          ret_valid_r[o] <= i_open_ret_valid[p];
          ret_all_r[o] <= i_open_ret_all[p];
          ret_rn_r[o] <= i_open_ret_rn[p];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pending_r <= pending_nxt;
    half_r <= half_nxt;
    count_r <= count_nxt;
    kept_r <= kept_nxt;
    sd_kept_r <= sd_kept_nxt;
    sd_owner_r <= sd_owner_nxt;
    got_data_r <= got_data_nxt;
    data_pd_r <= data_pd_nxt;
    data_src_r <= data_src_nxt;
    data_rank_r <= data_rank_nxt;
    data_resp_r <= data_resp_nxt;
    resp_err_r <= resp_err_nxt;
    fwded_r <= fwded_nxt;
    fwd_state_r <= fwd_state_nxt;
    data_ptl_r <= data_ptl_nxt;
    data_pull_r <= data_pull_nxt;
  end

  // Merge the picked gather into its result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= pick_valid && ((pick_onehot & kill) == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      done_r.owner <= pick;
      done_r.result.kept <= pick_kept;
      done_r.result.sd_kept <= pick_sd_kept;
      done_r.result.sd_owner <= pick_sd_owner;
      done_r.result.got_data <= pick_got_data;
      done_r.result.data_pd <= pick_data_pd;
      done_r.result.data_resp <= pick_data_resp;
      done_r.result.data_src <= pick_data_src;
      done_r.result.resp_err <= resp_err_e'(pick_resp_err);
      done_r.result.fwded <= pick_fwded;
      done_r.result.fwd_state <= pick_fwd_state;
      done_r.result.data_ptl <= pick_data_ptl;
      done_r.result.data_pull <= pick_data_pull;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done = done_r;
  assign o_busy = (|open_r) || done_valid_r || rsp_snoop_r;

  // Assertions
  for (genvar p = 0; p < PORTS; p++) begin : g_open_checks
    a_open_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_open_valid[p] |-> i_open_owner[p] < OWNER_W'(OWNERS) &&
                     !open_r[i_open_owner[p]])
    else $error("snoop command for an owner whose gather is open");
  end

  a_open_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_open_valid[0] && i_open_valid[PORTS-1] && PORTS > 1 |->
                   i_open_owner[0] != i_open_owner[PORTS-1]);

  a_complete_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (complete_r & ~open_r) == '0);

  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      rsp_hit
  ) && $onehot0(
      dat_beat_hit
  ));

  // Each pending target is counted once
  for (genvar o = 0; o < OWNERS; o++) begin : g_owner_checks
    a_count_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r[o] |-> count_r[o] == popcount(
        pending_r[o]
    ))
    else $error("gather count differs from its pending targets");
  end

endmodule
