// Tracker watchdog and protocol reports

module ehn_tracker_report
  import ehn_pkg::*;
  import ehn_tracker_pkg::*;
#(
    localparam int N = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Watchdog
    input entry_vec_t i_wdog_fire,
    input err_rpt_t i_wdog_err[N],
    output logic o_tick,
    output entry_vec_t o_wdog_taken,
    output logic o_err_valid,
    output err_rpt_t o_err,

    // CompAck check
    input logic i_rsp_valid,
    input rsp_flit_t i_rsp,
    input logic i_ack_in,
    input entry_vec_t i_ack_stray,
    output logic o_proto_err_valid,
    output err_rpt_t o_proto_err
);

  localparam int TICK_W = 8;

  // Watchdog tick every 256 cycles and one report per cycle
  logic [TICK_W-1:0] tick_count_r;
  logic err_valid_r;
  err_rpt_t err_r;
  entry_vec_t wdog_pick;
  err_rpt_t wdog_pick_err;

  assign o_tick = (tick_count_r == '1);
  assign wdog_pick = first_set(i_wdog_fire);
  assign o_wdog_taken = wdog_pick;

  always_comb begin
    wdog_pick_err = '0;
    for (int i = 0; i < N; i++) begin
      wdog_pick_err = wdog_pick_err | (i_wdog_err[i] & {$bits(err_rpt_t) {wdog_pick[i]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
      err_valid_r  <= 1'b0;
    end else begin
      tick_count_r <= tick_count_r + 1'b1;
      err_valid_r  <= |i_wdog_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    err_r <= wdog_pick_err;
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Log a CompAck that no entry expects as a protocol error, in the layout of the
  // snoop engine's unexpected responses with its own kind code
  localparam logic [3:0] PROTO_KIND_ACK = 4'h3;

  logic ack_any;
  logic proto_valid_r;
  err_rpt_t proto_r;

  assign ack_any = i_rsp_valid && i_rsp.opcode == RSP_COMP_ACK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      proto_valid_r <= 1'b0;
    end else begin
      proto_valid_r <= ack_any && (!i_ack_in || (i_ack_stray != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_any) begin
      proto_r.sev <= ERR_SEV_UNCORR;
      proto_r.addr <= '0;
      proto_r.info <= {
        PROTO_KIND_ACK,
        i_rsp.opcode,
        1'b0,
        i_rsp.src_id,
        i_rsp.txn_id,
        3'b0,
        i_rsp.resp_err,
        i_rsp.resp
      };
    end
  end

  assign o_proto_err_valid = proto_valid_r;
  assign o_proto_err = proto_r;

  // Fields this module does not use
  logic unused_fields;
  assign unused_fields = ^i_rsp;

  // Assertions
  a_wdog_report_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wdog_taken));

  a_ack_in_is_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_in |-> ack_any);

endmodule
