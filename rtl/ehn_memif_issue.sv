// Memory request pick

module ehn_memif_issue
  import ehn_pkg::*;
#(
    parameter  int SLOTS  = MEM_RD_MAX + MEM_WR_MAX,
    localparam int SLOT_W = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slots that may be sent, and the advance when the pick is taken
    input logic [SLOTS-1:0] i_ready,
    input logic i_advance,
    output logic o_valid,
    output logic [SLOTS-1:0] o_grant,
    output logic [SLOT_W-1:0] o_idx,

    // Fields of every slot, and those of the picked one
    input line_addr_t [SLOTS-1:0] i_addr,
    input node_id_t [SLOTS-1:0] i_tgt,
    input trk_id_t [SLOTS-1:0] i_trk,
    input node_id_t [SLOTS-1:0] i_ret_nid,
    input txn_id_t [SLOTS-1:0] i_ret_txn,
    input logic [SLOTS-1:0] i_direct,
    output line_addr_t o_addr,
    output node_id_t o_tgt,
    output trk_id_t o_trk,
    output node_id_t o_ret_nid,
    output txn_id_t o_ret_txn,
    output logic o_direct
);

  localparam int ISSUE_GROUP = 16;
  localparam int ISSUE_GROUPS = (SLOTS + ISSUE_GROUP - 1) / ISSUE_GROUP;
  localparam int ISSUE_GROUP_W = $clog2(ISSUE_GROUP);
  localparam int ISSUE_GROUPS_W = (ISSUE_GROUPS > 1) ? $clog2(ISSUE_GROUPS) : 1;

  // Arbitrate round-robin in two levels, among the groups of 16 slots and
  // within the picked group, because a single arbiter over all slots missed
  // the clock in its priority update
  logic [ISSUE_GROUPS-1:0][ISSUE_GROUP-1:0] group_req;
  logic [ISSUE_GROUPS-1:0][ISSUE_GROUP-1:0] group_grant;
  logic [ISSUE_GROUPS-1:0][ISSUE_GROUP_W-1:0] group_idx;
  logic [ISSUE_GROUPS-1:0] group_valid;
  logic [ISSUE_GROUPS-1:0] top_grant;
  logic [ISSUE_GROUPS_W-1:0] top_idx;
  logic [ISSUE_GROUP_W-1:0] issue_low;

  assign group_req = (ISSUE_GROUPS * ISSUE_GROUP)'(i_ready);

  for (genvar g = 0; g < ISSUE_GROUPS; g++) begin : g_issue
    ehn_rr_arb #(
        .N(ISSUE_GROUP)
    ) u_issue_group (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (group_req[g]),
        .i_advance  (i_advance && top_grant[g]),
        .o_valid    (group_valid[g]),
        .o_grant    (group_grant[g]),
        .o_grant_idx(group_idx[g])
    );
  end

  ehn_rr_arb #(
      .N(ISSUE_GROUPS)
  ) u_issue_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (group_valid),
      .i_advance  (i_advance),
      .o_valid    (o_valid),
      .o_grant    (top_grant),
      .o_grant_idx(top_idx)
  );

  // Select the picked group's grant and index with the one-hot group grant
  always_comb begin
    logic [ISSUE_GROUPS*ISSUE_GROUP-1:0] grant_all;
    issue_low = '0;
    for (int g = 0; g < ISSUE_GROUPS; g++) begin
      grant_all[g*ISSUE_GROUP+:ISSUE_GROUP] = group_grant[g] & {ISSUE_GROUP{top_grant[g]}};
      issue_low = issue_low | (group_idx[g] & {ISSUE_GROUP_W{top_grant[g]}});
    end
    o_grant = grant_all[SLOTS-1:0];
  end

  assign o_idx = SLOT_W'({top_idx, issue_low});

  // Select the wide fields with the one-hot grant, which keeps the encoded index
  // and its fanout off the path
  always_comb begin
    o_addr = '0;
    o_tgt = '0;
    o_trk = '0;
    o_ret_nid = '0;
    o_ret_txn = '0;
    for (int s = 0; s < SLOTS; s++) begin
      o_addr = o_addr | (i_addr[s] & {LINE_ADDR_W{o_grant[s]}});
      o_tgt = o_tgt | (i_tgt[s] & {NODE_ID_W{o_grant[s]}});
      o_trk = o_trk | (i_trk[s] & {TRK_ID_W{o_grant[s]}});
      o_ret_nid = o_ret_nid | (i_ret_nid[s] & {NODE_ID_W{o_grant[s]}});
      o_ret_txn = o_ret_txn | (i_ret_txn[s] & {TXN_ID_W{o_grant[s]}});
    end
    o_direct = (i_direct & o_grant) != '0;
  end

  // Assertions
  a_grant_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_ready) == '0 && $onehot0(
      o_grant
  ));

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_grant != '0));

endmodule
