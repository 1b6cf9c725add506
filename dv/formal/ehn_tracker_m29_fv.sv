// Tracker RSP slot against its mutant M29

`ifndef FORMAL
// Tracker with its RSP slot brought out. Inputs left open here are made free by
// the proof script.
module ehn_tracker_m29_probe
  import ehn_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  node_id_t                       i_node_id,
    input  logic                           i_irsp_valid,
    input  ingress_rsp_t                   i_irsp,
    input  logic                           i_txrsp_ready,
    output logic                           o_txrsp_valid,
    output logic                           o_txrsp_trk,
    output trk_id_t                        o_txrsp_id,
    output logic                           o_load_en,
    output logic                           o_pick_ingress,
    output logic                           o_rsp_any,
    output logic         [TRK_ENTRIES-1:0] o_rsp_busy
);

  ehn_tracker u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (),
      .i_node_id        (i_node_id),
      .i_alloc_valid    (),
      .i_alloc          (),
      .o_retire_valid   (),
      .o_retire_class   (),
      .i_irsp_valid     (i_irsp_valid),
      .i_irsp           (i_irsp),
      .o_irsp_ready     (),
      .i_vb_valid       (),
      .i_vb_addr        (),
      .i_vb_freed       (),
      .o_pres_valid     (),
      .o_pres           (),
      .i_pres_ready     (),
      .o_preq_valid     (),
      .o_preq           (),
      .i_preq_ready     (),
      .i_out_valid      (),
      .i_out            (),
      .i_lock_sf_set    (),
      .o_lock_sf_mask   (),
      .i_lock_slc_set   (),
      .o_lock_slc_mask  (),
      .o_resv           (),
      .i_db_freed       (),
      .i_memrd_freed    (),
      .i_memwr_freed    (),
      .i_snp_cmd_valid  (),
      .i_snp_cmd_owner  (),
      .i_snp_done_valid (),
      .i_snp_done       (),
      .i_rsp_valid      (),
      .i_rsp            (),
      .i_dat_evt_valid  (),
      .i_dat_evt        (),
      .i_slc_done_valid (),
      .i_slc_done       (),
      .o_txrsp_valid    (),
      .o_txrsp          (),
      .i_txrsp_ready    (i_txrsp_ready),
      .o_send_valid     (),
      .o_send           (),
      .i_send_ready     (),
      .i_send_done_valid(),
      .i_send_done_tag  (),
      .o_free_valid     (),
      .o_free_line      (),
      .o_close_valid    (),
      .o_close_owner    (),
      .o_err_valid      (),
      .o_err            (),
      .o_proto_err_valid(),
      .o_proto_err      (),
      .i_absorb_clear   (),
      .o_idle           ()
  );

  assign o_txrsp_valid = u_dut.u_tx.txrsp_valid_r;
  assign o_txrsp_trk = u_dut.u_tx.txrsp_trk_r;
  assign o_txrsp_id = u_dut.u_tx.txrsp_id_r;
  assign o_load_en = u_dut.u_tx.rsp_load_en;
  assign o_pick_ingress = u_dut.u_tx.pick_ingress;
  assign o_rsp_any = u_dut.u_tx.rsp_any;

  for (genvar e = 0; e < TRK_ENTRIES; e++) begin : g_busy
    assign o_rsp_busy[e] = u_dut.g_entry[e].u_entry.u_resp.rsp_busy_r;
  end

endmodule

`else
module ehn_tracker_m29_fv
  import ehn_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input node_id_t     i_node_id,
    input logic         i_irsp_valid,
    input ingress_rsp_t i_irsp,
    input logic         i_txrsp_ready
);

  logic txrsp_valid;
  logic txrsp_trk;
  trk_id_t txrsp_id;
  logic load_en;
  logic pick_ingress;
  logic rsp_any;
  logic [TRK_ENTRIES-1:0] rsp_busy;

  ehn_tracker_m29_probe u_probe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_node_id     (i_node_id),
      .i_irsp_valid  (i_irsp_valid),
      .i_irsp        (i_irsp),
      .i_txrsp_ready (i_txrsp_ready),
      .o_txrsp_valid (txrsp_valid),
      .o_txrsp_trk   (txrsp_trk),
      .o_txrsp_id    (txrsp_id),
      .o_load_en     (load_en),
      .o_pick_ingress(pick_ingress),
      .o_rsp_any     (rsp_any),
      .o_rsp_busy    (rsp_busy)
  );

  // The mutant's copy of txrsp_trk_r, fed from the same signals
  logic mutant_trk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mutant_trk_r <= 1'b0;
    end else if (load_en) begin
      mutant_trk_r <= !pick_ingress || rsp_any;
    end
  end

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // The two copies differ only where the mutant marks a flit from ingress as the
  // tracker's. Its rsp_done then reaches the entry named by txrsp_id_r, which must
  // have no response in the slot, so that entry's rsp_busy_r stays the same.
  always_comb begin
    if (started_r && i_rst_n) begin
      f_same_busy : assert (!(txrsp_valid && mutant_trk_r && !txrsp_trk) || !rsp_busy[txrsp_id]);
    end
  end

  // Reach the cycle in which the copies differ
  always_comb begin
    if (started_r && i_rst_n) begin
      c_differs : cover (txrsp_valid && mutant_trk_r && !txrsp_trk && i_txrsp_ready);
    end
  end

  // An entry holds rsp_busy_r only while its own flit is in the slot
  for (genvar e = 0; e < TRK_ENTRIES; e++) begin : g_busy
    always_comb begin
      if (started_r && i_rst_n) begin
        f_busy_in_slot :
        assert (!rsp_busy[e] || (txrsp_valid && txrsp_trk && txrsp_id == trk_id_t'(e)));
      end
    end
  end

endmodule
`endif
