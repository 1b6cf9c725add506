// Tracker response and data sends

module ehn_tracker_tx
  import ehn_pkg::*;
#(
    parameter int N = TRK_ENTRIES,
    parameter int ARB_GROUPS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input node_id_t i_node_id,
    input logic i_irsp_valid,
    input ingress_rsp_t i_irsp,
    output logic o_irsp_ready,
    input logic [N-1:0] i_rsp_want,
    input rsp_flit_t i_rsp[N],
    output logic [N-1:0] o_rsp_load,
    output logic [N-1:0] o_rsp_done,
    output logic o_txrsp_valid,
    output rsp_flit_t o_txrsp,
    input logic i_txrsp_ready,
    input logic i_slc_in,
    input trk_id_t i_slc_trk,
    input logic [N-1:0] i_slc_en,
    input logic [N-1:0] i_send_want,
    input logic [N-1:0] i_send_armed,
    input db_send_t i_send[N],
    output logic [N-1:0] o_send_load,
    output logic [N-1:0] o_send_done,
    output logic o_send_valid,
    output db_send_t o_send,
    input logic i_send_ready,
    input logic i_send_done_valid,
    input owner_t i_send_done_tag
);

  typedef logic [N-1:0] entry_vec_t;

  // Outbound RSP: entries round-robin, then alternate with ingress
  logic txrsp_valid_r;
  rsp_flit_t txrsp_r;
  logic txrsp_trk_r;
  trk_id_t txrsp_id_r;
  logic last_ingress_r;
  logic rsp_any_r;
  logic rsp_load_en;
  entry_vec_t rsp_grant;
  trk_id_t rsp_grant_idx;
  logic rsp_any;
  logic ingress_turn;
  logic pick_ingress;
  logic rsp_advance;
  rsp_flit_t rsp_pick;
  rsp_flit_t irsp_flit;

  assign rsp_load_en  = !txrsp_valid_r || i_txrsp_ready;
  assign ingress_turn = !rsp_any_r || !last_ingress_r;
  assign pick_ingress = i_irsp_valid && ingress_turn;
  assign o_irsp_ready = rsp_load_en && ingress_turn;
  assign rsp_advance  = rsp_load_en && rsp_any && !pick_ingress;
  assign o_rsp_load   = rsp_advance ? rsp_grant : '0;

  ehn_tracker_arb #(
      .N     (N),
      .GROUPS(ARB_GROUPS)
  ) u_rsp_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_rsp_want),
      .i_advance  (rsp_advance),
      .o_valid    (rsp_any),
      .o_grant    (rsp_grant),
      .o_grant_idx(rsp_grant_idx)
  );

  always_comb begin
    rsp_pick = '0;
    for (int i = 0; i < N; i++) begin
      rsp_pick = rsp_pick | (i_rsp[i] & {$bits(rsp_flit_t) {rsp_grant[i]}});
    end
    rsp_pick.src_id = i_node_id;
    irsp_flit = '0;
    irsp_flit.tgt_id = i_irsp.tgt_id;
    irsp_flit.src_id = i_node_id;
    irsp_flit.txn_id = i_irsp.txn_id;
    irsp_flit.opcode = i_irsp.opcode;
    irsp_flit.pcrd_type = i_irsp.pcrd_type;
    irsp_flit.dbid = i_irsp.dbid;
    irsp_flit.resp_err = i_irsp.resp_err;
  end

  // Decide the ingress turn from the entries' wants of the cycle before, to keep
  // the entries' response state off the ingress ready. A want that has just
  // appeared lets ingress go a second time in a row.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_any_r <= 1'b0;
    end else begin
      rsp_any_r <= |i_rsp_want;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txrsp_valid_r <= 1'b0;
      txrsp_trk_r <= 1'b0;
      last_ingress_r <= 1'b0;
    end else if (rsp_load_en) begin
      txrsp_valid_r <= pick_ingress || rsp_any;
      txrsp_trk_r   <= !pick_ingress && rsp_any;
      if (pick_ingress || rsp_any) begin
        last_ingress_r <= pick_ingress;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_load_en) begin
      txrsp_r <= pick_ingress ? irsp_flit : rsp_pick;
      txrsp_id_r <= rsp_grant_idx;
    end
  end

  assign o_txrsp_valid = txrsp_valid_r;
  assign o_txrsp = txrsp_r;

  always_comb begin
    o_rsp_done = '0;
    if (txrsp_valid_r && i_txrsp_ready && txrsp_trk_r) begin
      o_rsp_done[txrsp_id_r] = 1'b1;
    end
  end

  // CompData sends, round-robin across entries. The SLC done of an armed read hit
  // loads the send register directly, ahead of the arbiter, which then holds.
  logic send_valid_r;
  db_send_t send_r;
  logic send_load_en;
  entry_vec_t send_grant;
  trk_id_t unused_send_idx;
  logic send_any;
  db_send_t send_pick;
  logic send_fast;
  db_send_t send_fast_pick;

  assign send_load_en = !send_valid_r || i_send_ready;
  assign send_fast = i_slc_in && i_send_armed[i_slc_trk] && send_load_en;
  assign send_fast_pick = i_send[i_slc_trk];
  assign o_send_load = send_fast ? i_slc_en : (send_load_en ? send_grant : '0);

  ehn_tracker_arb #(
      .N     (N),
      .GROUPS(ARB_GROUPS)
  ) u_send_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_send_want),
      .i_advance  (send_load_en && !send_fast),
      .o_valid    (send_any),
      .o_grant    (send_grant),
      .o_grant_idx(unused_send_idx)
  );

  always_comb begin
    send_pick = '0;
    for (int i = 0; i < N; i++) begin
      send_pick = send_pick | (i_send[i] & {$bits(db_send_t) {send_grant[i]}});
    end
    o_send_done = '0;
    if (i_send_done_valid && i_send_done_tag < owner_t'(N)) begin
      o_send_done[trk_id_t'(i_send_done_tag)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_valid_r <= 1'b0;
    end else if (send_load_en) begin
      send_valid_r <= send_fast || send_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_load_en) begin
      send_r <= send_fast ? send_fast_pick : send_pick;
    end
  end

  assign o_send_valid = send_valid_r;
  assign o_send = send_r;

  // Assertions
  a_txrsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_txrsp_valid && !i_txrsp_ready |=> o_txrsp_valid && $stable(
      o_txrsp
  ));

  a_send_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_send_valid && !i_send_ready |=> o_send_valid && $stable(
      o_send
  ));

  a_irsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_irsp_valid && !o_irsp_ready |=> i_irsp_valid && $stable(
      i_irsp
  ));

  a_send_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_send_load));

endmodule
