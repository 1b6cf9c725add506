// Credited mesh link

module ehn_link
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_req_credit_en,
    input logic i_rxreq_flitv,
    input req_wire_t i_rxreq_flit,
    output logic o_rxreq_lcrdv,
    input logic i_rxrsp_flitv,
    input rsp_wire_t i_rxrsp_flit,
    output logic o_rxrsp_lcrdv,
    input logic i_rxdat_flitv,
    input dat_wire_t i_rxdat_flit,
    output logic o_rxdat_lcrdv,
    output logic o_txreq_flitv,
    output req_wire_t o_txreq_flit,
    input logic i_txreq_lcrdv,
    output logic o_txrsp_flitv,
    output rsp_wire_t o_txrsp_flit,
    input logic i_txrsp_lcrdv,
    output logic o_txsnp_flitv,
    output snp_wire_t o_txsnp_flit,
    input logic i_txsnp_lcrdv,
    output logic o_txdat_flitv,
    output dat_wire_t o_txdat_flit,
    input logic i_txdat_lcrdv,
    output logic o_req_valid,
    output req_flit_t o_req,
    input logic i_req_ready,
    output logic o_rsp_valid,
    output logic o_dvm_rsp_valid,
    output rsp_flit_t o_rsp,
    output logic o_dat_valid,
    output logic o_dvm_dat_valid,
    output dat_flit_t o_dat,
    input logic i_req_valid,
    input req_flit_t i_req,
    output logic o_req_ready,
    input logic i_rsp_valid,
    input rsp_flit_t i_rsp,
    output logic o_rsp_ready,
    input logic i_snp_valid,
    input snp_flit_t i_snp,
    output logic o_snp_ready,
    input logic i_dat_valid,
    input dat_flit_t i_dat,
    output logic o_dat_ready,
    output logic o_err_valid,
    output err_rpt_t o_err
);

  localparam int CREDIT_W = $clog2(LINK_CREDITS + 1);
  localparam logic [CREDIT_W-1:0] CREDITS = CREDIT_W'(LINK_CREDITS);
  localparam int FIFO_COUNT_W = $clog2(LINK_CREDITS + 1);

  // Channel numbers
  localparam int RX_REQ = 0;
  localparam int RX_RSP = 1;
  localparam int RX_DAT = 2;
  localparam int RX_CHANNELS = 3;
  localparam int TX_REQ = 0;
  localparam int TX_RSP = 1;
  localparam int TX_SNP = 2;
  localparam int TX_DAT = 3;
  localparam int TX_CHANNELS = 4;

  // Error info layout
  localparam int INFO_REQ_LSB = 0;
  localparam int INFO_RSP_LSB = 8;
  localparam int INFO_DAT_LSB = 16;
  localparam int INFO_TXN_LSB = 24;

  typedef logic [CREDIT_W-1:0] credit_t;

  // RX input registers
  logic rxreq_valid_r;
  req_wire_t rxreq_r;
  logic rxrsp_valid_r;
  rsp_wire_t rxrsp_r;
  logic rxdat_valid_r;
  dat_wire_t rxdat_r;

  // RX parity check
  logic [REQ_PAR_W-1:0] req_par_bad;
  logic [RSP_PAR_W-1:0] rsp_par_bad;
  logic [DAT_PAR_W-1:0] dat_par_bad;
  logic req_drop;
  logic rsp_drop;
  logic dat_drop;
  logic req_good;
  logic rsp_good;
  logic dat_good;
  logic rsp_dvm;
  logic dat_dvm;

  // REQ FIFO
  logic req_fifo_push;
  logic req_fifo_push_ready;
  logic req_fifo_valid;
  logic req_fifo_pop;
  logic [REQ_FLIT_W-1:0] req_fifo_data;
  logic [FIFO_COUNT_W-1:0] req_fifo_count;
  logic req_bypass;

  // RX credits
  logic [RX_CHANNELS-1:0][1:0] rx_freed;
  logic [RX_CHANNELS-1:0] rx_enable;
  logic [RX_CHANNELS-1:0] rx_flitv;
  logic [RX_CHANNELS-1:0] rx_send;
  logic [RX_CHANNELS-1:0] rx_lcrdv_r;
  credit_t [RX_CHANNELS-1:0] rx_pool_r;
  credit_t [RX_CHANNELS-1:0] rx_pool_nxt;
  credit_t [RX_CHANNELS-1:0] rx_out_r;
  credit_t [RX_CHANNELS-1:0] rx_out_nxt;

  // TX credits and registers
  logic [TX_CHANNELS-1:0] tx_lcrdv;
  logic [TX_CHANNELS-1:0] tx_valid;
  logic [TX_CHANNELS-1:0] tx_ready;
  logic [TX_CHANNELS-1:0] tx_send;
  logic [TX_CHANNELS-1:0] tx_flitv_r;
  credit_t [TX_CHANNELS-1:0] tx_credit_r;
  credit_t [TX_CHANNELS-1:0] tx_credit_nxt;
  req_wire_t txreq_r;
  rsp_wire_t txrsp_r;
  snp_wire_t txsnp_r;
  dat_wire_t txdat_r;

  // Error capture
  logic err_any;
  logic err_fatal;
  logic err_valid_r;
  err_rpt_t err_nxt;
  err_rpt_t err_r;

  // Register inbound flits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxreq_valid_r <= 1'b0;
      rxrsp_valid_r <= 1'b0;
      rxdat_valid_r <= 1'b0;
    end else begin
      rxreq_valid_r <= i_rxreq_flitv;
      rxrsp_valid_r <= i_rxrsp_flitv;
      rxdat_valid_r <= i_rxdat_flitv;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rxreq_flitv) begin
      rxreq_r <= i_rxreq_flit;
    end
    if (i_rxrsp_flitv) begin
      rxrsp_r <= i_rxrsp_flit;
    end
  end

  // Load the DAT flit every cycle, so that the late valid reaches no enable of the wide
  // register. Only rxdat_valid_r qualifies what it holds.
  always_ff @(posedge i_clk) begin
    rxdat_r <= i_rxdat_flit;
  end

  // Check even parity per 64-bit chunk
  assign req_par_bad = {REQ_PAR_W{rxreq_valid_r}} & (rxreq_r.par ^ REQ_PAR_W'(chunk_parity(
      512'(rxreq_r.f), REQ_FLIT_W
  )));
  assign rsp_par_bad = {RSP_PAR_W{rxrsp_valid_r}} & (rxrsp_r.par ^ RSP_PAR_W'(chunk_parity(
      512'(rxrsp_r.f), RSP_FLIT_W
  )));
  assign dat_par_bad = {DAT_PAR_W{rxdat_valid_r}} & (rxdat_r.par ^ DAT_PAR_W'(chunk_parity(
      512'(rxdat_r.f), DAT_FLIT_W
  )));

  // Drop flits with a bad header chunk
  assign req_drop = |req_par_bad;
  assign rsp_drop = |rsp_par_bad;
  assign dat_drop = |dat_par_bad[DAT_PAR_W-1:GRANS_PER_BEAT];
  assign req_good = rxreq_valid_r && !req_drop;

  // Hold REQ flits for the ingress, bypassing an empty FIFO
  assign req_bypass = req_good && !req_fifo_valid && i_req_ready;
  assign req_fifo_push = req_good && !req_bypass;
  assign req_fifo_pop = req_fifo_valid && i_req_ready;

  ehn_fifo #(
      .WIDTH(REQ_FLIT_W),
      .DEPTH(LINK_CREDITS)
  ) u_req_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(req_fifo_push),
      .o_push_ready(req_fifo_push_ready),
      .i_push_data (rxreq_r.f),
      .o_pop_valid (req_fifo_valid),
      .i_pop_ready (req_fifo_pop),
      .o_pop_data  (req_fifo_data),
      .o_count     (req_fifo_count)
  );

  assign o_req_valid = req_fifo_valid || req_good;
  assign o_req = req_fifo_valid ? req_flit_t'(req_fifo_data) : rxreq_r.f;

  // Deliver RSP and DAT at once, poisoning granules with bad parity. Flits in the
  // DVM TxnID range go to the DVM slots alone.
  assign rsp_good = rxrsp_valid_r && !rsp_drop;
  assign dat_good = rxdat_valid_r && !dat_drop;
  assign rsp_dvm = (rxrsp_r.f.txn_id[TXN_ID_W-1:DVM_ID_W] == TXN_DVM_BASE[TXN_ID_W-1:DVM_ID_W]);
  assign dat_dvm = (rxdat_r.f.txn_id[TXN_ID_W-1:DVM_ID_W] == TXN_DVM_BASE[TXN_ID_W-1:DVM_ID_W]);
  assign o_rsp_valid = rsp_good && !rsp_dvm;
  assign o_dvm_rsp_valid = rsp_good && rsp_dvm;
  assign o_rsp = rxrsp_r.f;
  assign o_dat_valid = dat_good && !dat_dvm;
  assign o_dvm_dat_valid = dat_good && dat_dvm;

  always_comb begin
    o_dat = rxdat_r.f;
    o_dat.poison = rxdat_r.f.poison | dat_par_bad[GRANS_PER_BEAT-1:0];
  end

  // Return RX credits, one per cycle
  assign rx_enable = {1'b1, 1'b1, i_req_credit_en};
  assign rx_flitv = {i_rxdat_flitv, i_rxrsp_flitv, i_rxreq_flitv};
  // A dropped flit and a FIFO pop can free two REQ entries in one cycle
  assign rx_freed[RX_REQ] = 2'(req_fifo_pop || req_bypass) + 2'(rxreq_valid_r && req_drop);
  assign rx_freed[RX_RSP] = 2'(rxrsp_valid_r);
  assign rx_freed[RX_DAT] = 2'(rxdat_valid_r);

  always_comb begin
    for (int ch = 0; ch < RX_CHANNELS; ch++) begin
      rx_send[ch] = rx_enable[ch] && (rx_pool_r[ch] != '0);
      rx_pool_nxt[ch] = rx_pool_r[ch] - credit_t'(rx_send[ch]) + credit_t'(rx_freed[ch]);
      rx_out_nxt[ch] = rx_out_r[ch] + credit_t'(rx_lcrdv_r[ch]) - credit_t'(rx_flitv[ch]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_pool_r  <= {RX_CHANNELS{CREDITS}};
      rx_out_r   <= '0;
      rx_lcrdv_r <= '0;
    end else begin
      rx_pool_r  <= rx_pool_nxt;
      rx_out_r   <= rx_out_nxt;
      rx_lcrdv_r <= rx_send;
    end
  end

  assign o_rxreq_lcrdv = rx_lcrdv_r[RX_REQ];
  assign o_rxrsp_lcrdv = rx_lcrdv_r[RX_RSP];
  assign o_rxdat_lcrdv = rx_lcrdv_r[RX_DAT];

  // Count TX credits from the partner
  assign tx_lcrdv = {i_txdat_lcrdv, i_txsnp_lcrdv, i_txrsp_lcrdv, i_txreq_lcrdv};
  assign tx_valid = {i_dat_valid, i_snp_valid, i_rsp_valid, i_req_valid};

  always_comb begin
    for (int ch = 0; ch < TX_CHANNELS; ch++) begin
      tx_ready[ch] = (tx_credit_r[ch] != '0);
      tx_send[ch] = tx_valid[ch] && tx_ready[ch];
      tx_credit_nxt[ch] = tx_credit_r[ch] + credit_t'(tx_lcrdv[ch]) - credit_t'(tx_send[ch]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_credit_r <= '0;
      tx_flitv_r  <= '0;
    end else begin
      tx_credit_r <= tx_credit_nxt;
      tx_flitv_r  <= tx_send;
    end
  end

  assign o_req_ready = tx_ready[TX_REQ];
  assign o_rsp_ready = tx_ready[TX_RSP];
  assign o_snp_ready = tx_ready[TX_SNP];
  assign o_dat_ready = tx_ready[TX_DAT];

  // Load TX registers with parity
  always_ff @(posedge i_clk) begin
    if (tx_send[TX_REQ]) begin
      txreq_r.f   <= i_req;
      txreq_r.par <= REQ_PAR_W'(chunk_parity(512'(i_req), REQ_FLIT_W));
    end
    if (tx_send[TX_RSP]) begin
      txrsp_r.f   <= i_rsp;
      txrsp_r.par <= RSP_PAR_W'(chunk_parity(512'(i_rsp), RSP_FLIT_W));
    end
    if (tx_send[TX_SNP]) begin
      txsnp_r.f   <= i_snp;
      txsnp_r.par <= SNP_PAR_W'(chunk_parity(512'(i_snp), SNP_FLIT_W));
    end
    if (tx_send[TX_DAT]) begin
      txdat_r.f   <= i_dat;
      txdat_r.par <= DAT_PAR_W'(chunk_parity(512'(i_dat), DAT_FLIT_W));
    end
  end

  assign o_txreq_flitv = tx_flitv_r[TX_REQ];
  assign o_txreq_flit = txreq_r;
  assign o_txrsp_flitv = tx_flitv_r[TX_RSP];
  assign o_txrsp_flit = txrsp_r;
  assign o_txsnp_flitv = tx_flitv_r[TX_SNP];
  assign o_txsnp_flit = txsnp_r;
  assign o_txdat_flitv = tx_flitv_r[TX_DAT];
  assign o_txdat_flit = txdat_r;

  // Merge the parity errors of all RX channels into one report
  assign err_any = (|req_par_bad) || (|rsp_par_bad) || (|dat_par_bad);
  assign err_fatal = req_drop || rsp_drop || dat_drop;

  always_comb begin
    err_nxt = '0;
    err_nxt.sev = err_fatal ? ERR_SEV_FATAL : ERR_SEV_UNCORR;
    err_nxt.info[INFO_REQ_LSB+:8] = 8'(req_par_bad);
    err_nxt.info[INFO_RSP_LSB+:8] = 8'(rsp_par_bad);
    err_nxt.info[INFO_DAT_LSB+:8] = 8'(dat_par_bad);
    if (|dat_par_bad) begin
      err_nxt.info[INFO_TXN_LSB+:8] = rxdat_r.f.txn_id;
    end else if (|rsp_par_bad) begin
      err_nxt.info[INFO_TXN_LSB+:8] = rxrsp_r.f.txn_id;
    end else begin
      err_nxt.info[INFO_TXN_LSB+:8] = rxreq_r.f.txn_id;
    end

    // Take the address from a dropped REQ flit, whatever else failed
    if (req_drop) begin
      err_nxt.addr = rxreq_r.f.addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= err_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_any) begin
      err_r <= err_nxt;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Assertions
  logic req_stall;

  if (TXN_DVM_BASE[DVM_ID_W-1:0] != '0) begin : g_bad_dvm_base
    $error("the DVM TxnID range must be aligned to its size");
  end

  a_rx_one_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(o_rsp_valid && o_dvm_rsp_valid) && !(o_dat_valid && o_dvm_dat_valid));

  a_req_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_fifo_push |-> req_fifo_push_ready);

  a_req_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(req_fifo_count) + 32'(rx_out_r[RX_REQ]) + 32'(rx_pool_r[RX_REQ])
                   + 32'(rx_lcrdv_r[RX_REQ]) + 32'(rxreq_valid_r) == LINK_CREDITS);

  assign req_stall = o_req_valid && !i_req_ready;

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall |=> o_req_valid);

  a_req_hold_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall |=> $stable(o_req));

  a_no_req_credit_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req_credit_en |=> !o_rxreq_lcrdv);

  for (genvar ch = 0; ch < RX_CHANNELS; ch++) begin : g_rx_assert
    a_rx_pool_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_pool_r[ch] <= CREDITS);

    a_rx_out_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_out_r[ch] <= CREDITS);

    a_rx_flit_with_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rx_flitv[ch] |-> rx_out_r[ch] != '0 || rx_lcrdv_r[ch])
    else $error("link partner sent a flit without a credit");
  end

  for (genvar ch = 0; ch < TX_CHANNELS; ch++) begin : g_tx_assert
    a_tx_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_credit_r[ch] <= CREDITS);

    a_tx_credit_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     tx_lcrdv[ch] |-> tx_credit_r[ch] != CREDITS || tx_send[ch])
    else $error("link partner returned more than the credit limit");

    a_tx_with_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_flitv_r[ch] |-> $past(
        tx_credit_r[ch]
    ) != '0);

    a_tx_one_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_send[ch] |=> tx_flitv_r[ch]);
  end

endmodule
