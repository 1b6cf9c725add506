// Tracker pass issue

module ehn_tracker_issue
  import ehn_pkg::*;
#(
    parameter int N = TRK_ENTRIES,
    parameter int ARB_GROUPS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_new_go,
    input trk_id_t i_new_id,
    input pass_req_t i_fresh,
    input logic [N-1:0] i_req_ready,
    input logic [N-1:0] i_replay_ready,
    input logic [N-1:0] i_replay_pick,
    input logic [N-1:0] i_result_ready,
    input pass_req_t i_pass[N],
    output logic [N-1:0] o_offer_load,
    output logic [N-1:0] o_accept,
    output logic o_preq_valid,
    output pass_req_t o_preq,
    input logic i_preq_ready,
    output logic o_pres_valid,
    output pass_req_t o_pres,
    input logic i_pres_ready
);

  typedef logic [N-1:0] entry_vec_t;

  // Request port: replays oldest first, then requests round-robin
  logic preq_off_valid_r;
  pass_req_t preq_off_r;
  logic fresh_go;
  logic preq_take;
  logic preq_load;
  entry_vec_t req_grant;
  trk_id_t unused_req_idx;
  logic req_any;
  logic req_advance;
  entry_vec_t preq_pick;
  pass_req_t preq_pick_pass;

  assign fresh_go = i_new_go && !preq_off_valid_r;
  assign o_preq_valid = preq_off_valid_r || fresh_go;
  assign o_preq = preq_off_valid_r ? preq_off_r : i_fresh;
  assign preq_take = o_preq_valid && i_preq_ready;
  assign preq_load = !preq_off_valid_r || preq_take;

  ehn_tracker_arb #(
      .N     (N),
      .GROUPS(ARB_GROUPS)
  ) u_req_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req_ready),
      .i_advance  (req_advance),
      .o_valid    (req_any),
      .o_grant    (req_grant),
      .o_grant_idx(unused_req_idx)
  );

  assign preq_pick   = (|i_replay_ready) ? i_replay_pick : req_grant;
  assign req_advance = preq_load && !(fresh_go && !i_preq_ready) && !(|i_replay_ready) && req_any;

  always_comb begin
    preq_pick_pass = '0;
    for (int i = 0; i < N; i++) begin
      preq_pick_pass = preq_pick_pass | (i_pass[i] & {$bits(pass_req_t) {preq_pick[i]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preq_off_valid_r <= 1'b0;
    end else if (fresh_go && !i_preq_ready) begin
      preq_off_valid_r <= 1'b1;
    end else if (preq_load) begin
      preq_off_valid_r <= |preq_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fresh_go && !i_preq_ready) begin
      preq_off_r <= i_fresh;
    end else if (preq_load) begin
      preq_off_r <= preq_pick_pass;
    end
  end

  // Result port, round-robin
  logic pres_off_valid_r;
  pass_req_t pres_off_r;
  logic pres_load;
  entry_vec_t res_grant;
  trk_id_t unused_res_idx;
  logic res_any;
  pass_req_t pres_pick_pass;

  assign o_pres_valid = pres_off_valid_r;
  assign o_pres = pres_off_r;
  assign pres_load = !pres_off_valid_r || i_pres_ready;

  ehn_tracker_arb #(
      .N     (N),
      .GROUPS(ARB_GROUPS)
  ) u_res_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_result_ready),
      .i_advance  (pres_load),
      .o_valid    (res_any),
      .o_grant    (res_grant),
      .o_grant_idx(unused_res_idx)
  );

  always_comb begin
    pres_pick_pass = '0;
    for (int i = 0; i < N; i++) begin
      pres_pick_pass = pres_pick_pass | (i_pass[i] & {$bits(pass_req_t) {res_grant[i]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pres_off_valid_r <= 1'b0;
    end else if (pres_load) begin
      pres_off_valid_r <= res_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pres_load) begin
      pres_off_r <= pres_pick_pass;
    end
  end

  // Mark offers and acceptances per entry
  always_comb begin
    o_offer_load = '0;
    o_accept = '0;
    if (fresh_go && !i_preq_ready) begin
      o_offer_load[i_new_id] = 1'b1;
    end else if (preq_load) begin
      o_offer_load = preq_pick;
    end
    if (pres_load) begin
      o_offer_load = o_offer_load | res_grant;
    end
    if (preq_take) begin
      o_accept[o_preq.trk] = 1'b1;
    end
    if (o_pres_valid && i_pres_ready) begin
      o_accept[o_pres.trk] = 1'b1;
    end
  end

  // Assertions
  a_preq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_preq_valid && !i_preq_ready |=> o_preq_valid && $stable(
      o_preq
  ));

  a_pres_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pres_valid && !i_pres_ready |=> o_pres_valid && $stable(
      o_pres
  ));

  a_accepts_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   preq_take && o_pres_valid && i_pres_ready |-> o_preq.trk != o_pres.trk);

  a_offer_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(preq_pick));

  a_pres_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pres_valid |-> o_pres.kind == PASS_RESULT);

  a_preq_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_preq_valid |-> o_preq.kind != PASS_RESULT);

endmodule
