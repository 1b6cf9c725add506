// Memory write data pick

module ehn_memif_send
  import ehn_pkg::*;
#(
    parameter int WR_SLOTS = MEM_WR_MAX,
    localparam int IDX_W = $clog2(WR_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write slots whose data may go, with their fields
    input logic [WR_SLOTS-1:0] i_ready,
    input db_line_t [WR_SLOTS-1:0] i_line,
    input node_id_t [WR_SLOTS-1:0] i_tgt,
    input txn_id_t [WR_SLOTS-1:0] i_dbid,
    input logic [WR_SLOTS-1:0] i_full,

    // Slot picked this cycle
    output logic o_load,
    output logic [IDX_W-1:0] o_idx,

    // Send request to the data buffer
    output logic o_send_valid,
    output db_send_t o_send,
    input logic i_send_ready
);

  logic send_any;
  // verilator lint_off UNUSEDSIGNAL
  logic [WR_SLOTS-1:0] send_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [IDX_W-1:0] send_idx;
  logic send_valid_r;
  db_send_t send_r;
  logic send_load;

  assign send_load = send_any && (!send_valid_r || i_send_ready);

  ehn_rr_arb #(
      .N(WR_SLOTS)
  ) u_send_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_ready),
      .i_advance  (send_load),
      .o_valid    (send_any),
      .o_grant    (send_grant),
      .o_grant_idx(send_idx)
  );

  db_send_t send_nxt;

  always_comb begin
    send_nxt = '0;
    send_nxt.tag = owner_t'(send_idx);
    send_nxt.line = i_line[send_idx];
    send_nxt.zero = 1'b0;
    send_nxt.release_line = 1'b1;
    send_nxt.tgt_id = i_tgt[send_idx];
    send_nxt.txn_id = i_dbid[send_idx];
    send_nxt.opcode = DAT_NON_COPY_BACK_WR_DATA;
    send_nxt.resp = RESP_I;
    send_nxt.resp_err = RESP_ERR_OK;
    send_nxt.dbid = '0;
    send_nxt.use_line_be = !i_full[send_idx];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_valid_r <= 1'b0;
    end else if (send_load) begin
      send_valid_r <= 1'b1;
    end else if (i_send_ready) begin
      send_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_load) begin
      send_r <= send_nxt;
    end
  end

  assign o_load = send_load;
  assign o_idx = send_idx;
  assign o_send_valid = send_valid_r;
  assign o_send = send_r;

  // Assertions
  a_send_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_send_valid && !i_send_ready |=> o_send_valid && $stable(
      o_send
  ));

  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_load |-> i_ready[send_idx]);

endmodule
