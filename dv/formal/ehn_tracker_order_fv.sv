// Tracker same-line serialization properties

`ifndef FORMAL
// Tracker with the chain state of its entries brought out. The proof reads it
// with the RTL.
module ehn_tracker_order_probe
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input node_id_t i_node_id,
    input logic i_alloc_valid,
    input trk_alloc_t i_alloc,
    input logic i_irsp_valid,
    input ingress_rsp_t i_irsp,
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input line_addr_t [VB_ENTRIES-1:0] i_vb_addr,
    input logic [VB_ENTRIES-1:0] i_vb_freed,
    input logic i_pres_ready,
    input logic i_preq_ready,
    input logic i_out_valid,
    input pass_out_t i_out,
    input logic i_db_freed,
    input logic i_memrd_freed,
    input logic i_memwr_freed,
    input logic i_txrsp_ready,
    input logic i_send_ready,
    output logic [TRK_ENTRIES-1:0] o_alloc,
    output logic [TRK_ENTRIES-1:0] o_live,
    output logic [TRK_ENTRIES-1:0][2:0] o_state,
    output line_addr_t [TRK_ENTRIES-1:0] o_line,
    output logic [TRK_ENTRIES-1:0] o_absorb,
    output logic [TRK_ENTRIES-1:0] o_err_flow,
    output logic [TRK_ENTRIES-1:0] o_retire,
    output logic [TRK_ENTRIES-1:0] o_has_next,
    output trk_id_t [TRK_ENTRIES-1:0] o_next
);

  ehn_tracker u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_node_id        (i_node_id),
      .i_alloc_valid    (i_alloc_valid),
      .i_alloc          (i_alloc),
      .o_retire_valid   (),
      .o_retire_class   (),
      .i_irsp_valid     (i_irsp_valid),
      .i_irsp           (i_irsp),
      .o_irsp_ready     (),
      .i_vb_valid       (i_vb_valid),
      .i_vb_addr        (i_vb_addr),
      .i_vb_freed       (i_vb_freed),
      .o_pres_valid     (),
      .o_pres           (),
      .i_pres_ready     (i_pres_ready),
      .o_preq_valid     (),
      .o_preq           (),
      .i_preq_ready     (i_preq_ready),
      .i_out_valid      (i_out_valid),
      .i_out            (i_out),
      .i_lock_sf_set    ('0),
      .o_lock_sf_mask   (),
      .i_lock_slc_set   ('0),
      .o_lock_slc_mask  (),
      .o_resv           (),
      .i_db_freed       (i_db_freed),
      .i_memrd_freed    (i_memrd_freed),
      .i_memwr_freed    (i_memwr_freed),
      .i_snp_cmd_valid  (1'b0),
      .i_snp_cmd_owner  ('0),
      .i_snp_done_valid (1'b0),
      .i_snp_done       ('0),
      .i_rsp_valid      (1'b0),
      .i_rsp            ('0),
      .i_dat_evt_valid  (1'b0),
      .i_dat_evt        ('0),
      .i_mem_done_valid (1'b0),
      .i_mem_done_trk   ('0),
      .i_slc_done_valid (1'b0),
      .i_slc_done       ('0),
      .i_monitor_valid  (1'b0),
      .i_monitor        ('0),
      .i_alu_done_valid (1'b0),
      .i_alu_done       ('0),
      .o_txrsp_valid    (),
      .o_txrsp          (),
      .i_txrsp_ready    (i_txrsp_ready),
      .o_send_valid     (),
      .o_send           (),
      .i_send_ready     (i_send_ready),
      .i_send_done_valid(1'b0),
      .i_send_done_tag  ('0),
      .o_free_valid     (),
      .o_free_line      (),
      .o_close_valid    (),
      .o_close_owner    (),
      .o_err_valid      (),
      .o_err            (),
      .o_proto_err_valid(),
      .o_proto_err      (),
      .i_absorb_clear   (1'b0),
      .o_absorbing      (),
      .o_contain_valid  (),
      .o_contain_addr   (),
      .i_contain_ready  (1'b1),
      .o_idle           ()
  );

  assign o_alloc = u_dut.alloc_en;
  assign o_live = u_dut.live;
  assign o_retire = u_dut.retire_sel;
  assign o_has_next = u_dut.has_next;

  for (genvar e = 0; e < TRK_ENTRIES; e++) begin : g_tap
    assign o_state[e] = u_dut.g_entry[e].u_entry.state_r;
    assign o_line[e] = u_dut.line_addr[e];
    assign o_absorb[e] = u_dut.g_entry[e].u_entry.absorb;
    assign o_err_flow[e] = u_dut.g_entry[e].u_entry.err_flow;
    assign o_next[e] = u_dut.next_id[e];
  end

endmodule
`endif

// Properties over the entries' chain state. An entry is active on its line
// from the cycle it leaves the new and chained states until it is freed,
// unless it completes through the error flow or is absorbed.
module ehn_tracker_order_fv
  import ehn_pkg::*;
#(
    parameter int ENTRIES = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [ENTRIES-1:0] i_alloc,
    input logic [ENTRIES-1:0] i_live,
    input logic [ENTRIES-1:0][2:0] i_state,
    input line_addr_t [ENTRIES-1:0] i_line,
    input logic [ENTRIES-1:0] i_absorb,
    input logic [ENTRIES-1:0] i_err_flow,
    input logic [ENTRIES-1:0] i_retire,
    input logic [ENTRIES-1:0] i_has_next,
    input trk_id_t [ENTRIES-1:0] i_next,
    output logic o_chain_start,
    output logic o_chain_wake
);

  // Entry state encoding of the RTL
  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_NEW = 3'd1;
  localparam logic [2:0] STATE_CHAIN = 3'd2;

  // Cycles from the retirement of the entry ahead to the chained entry's start
  localparam int WAKE_BOUND = 3;
  localparam int WAKE_W = 2;

  logic [ENTRIES-1:0] waiting;
  logic [ENTRIES-1:0] active;
  logic [ENTRIES-1:0] start;
  logic [ENTRIES-1:0] waiting_r;
  logic [ENTRIES-1:0] started_r;
  logic [ENTRIES-1:0] chained_r;
  logic [ENTRIES-1:0] older_r[ENTRIES];
  logic [ENTRIES-1:0] woken;
  logic [ENTRIES-1:0][WAKE_W-1:0] wake_age_r;

  // Decode the entries
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      waiting[e] = i_live[e] && (i_state[e] == STATE_NEW || i_state[e] == STATE_CHAIN);
      active[e]  = i_live[e] && !waiting[e] && !i_absorb[e] && !i_err_flow[e];
      start[e]   = waiting_r[e] && i_live[e] && !waiting[e];
    end
  end

  // Mark the entry that the retiring entry wakes
  always_comb begin
    woken = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_retire[e] && i_has_next[e] && 32'(i_next[e]) < ENTRIES) begin
        woken[i_next[e]] = 1'b1;
      end
    end
  end

  // Track allocation order, starts and wake-ups
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r  <= '0;
      started_r  <= '0;
      chained_r  <= '0;
      wake_age_r <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        older_r[e] <= '0;
      end
    end else begin
      waiting_r <= waiting;
      for (int e = 0; e < ENTRIES; e++) begin
        if (i_alloc[e]) begin
          started_r[e] <= 1'b0;
          chained_r[e] <= 1'b0;
          older_r[e]   <= i_live & ~i_alloc;
        end else begin
          if (i_live[e] && !waiting[e]) begin
            started_r[e] <= 1'b1;
          end
          if (i_live[e] && i_state[e] == STATE_CHAIN) begin
            chained_r[e] <= 1'b1;
          end
        end
        for (int f = 0; f < ENTRIES; f++) begin
          if (i_alloc[f]) begin
            older_r[e][f] <= 1'b0;
          end
        end
        if (woken[e] && i_state[e] == STATE_CHAIN) begin
          wake_age_r[e] <= WAKE_W'(1);
        end else if (wake_age_r[e] != '0 && wake_age_r[e] != WAKE_W'(WAKE_BOUND)) begin
          wake_age_r[e] <= wake_age_r[e] + 1'b1;
        end else begin
          wake_age_r[e] <= '0;
        end
      end
    end
  end

  // Same-line pairs: both active, and a start ahead of an older entry
  logic [ENTRIES-1:0] pair_active;
  logic [ENTRIES-1:0] pair_order;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      pair_active[e] = 1'b0;
      pair_order[e]  = 1'b0;
      for (int f = 0; f < ENTRIES; f++) begin
        if (f != e && i_line[f] == i_line[e]) begin
          pair_active[e] = pair_active[e] || (active[e] && active[f]);
          pair_order[e]  = pair_order[e] ||
              (start[e] && active[e] && i_live[f] && older_r[e][f] && !started_r[f]);
        end
      end
    end
  end

  // Report chained starts and wake-ups for the simulation's coverage
  assign o_chain_start = |(start & active & chained_r);
  assign o_chain_wake  = |woken;

`ifdef FORMAL
  // Properties as immediate assertions
  for (genvar e = 0; e < ENTRIES; e++) begin : g_check
    always_comb begin
      if (i_rst_n) begin
        f_one_active : assert (!pair_active[e]);
        f_start_order : assert (!pair_order[e]);
        f_wake_bound :
        assert (!(wake_age_r[e] == WAKE_W'(WAKE_BOUND) && i_live[e] && i_state[e] == STATE_CHAIN));
      end
    end
  end
`else
  // Properties
  for (genvar e = 0; e < ENTRIES; e++) begin : g_check
    a_one_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !pair_active[e])
    else $error("entry %0d active on line %h with another entry", e, i_line[e]);

    a_start_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !pair_order[e])
    else $error("entry %0d started ahead of an older entry to line %h", e, i_line[e]);

    a_wake_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(wake_age_r[e] == WAKE_W'(WAKE_BOUND) && i_live[e] &&
                       i_state[e] == STATE_CHAIN))
    else $error("entry %0d still chained %0d cycles after the entry ahead retired", e, WAKE_BOUND);
  end
`endif

endmodule

`ifdef FORMAL
// Proof top: the tracker with free inputs, allocations held to the lowest
// entries and addresses held to a few lines
module ehn_tracker_order_formal
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input node_id_t i_node_id,
    input logic i_alloc_valid,
    input trk_alloc_t i_alloc,
    input logic i_irsp_valid,
    input ingress_rsp_t i_irsp,
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input line_addr_t [VB_ENTRIES-1:0] i_vb_addr,
    input logic [VB_ENTRIES-1:0] i_vb_freed,
    input logic i_pres_ready,
    input logic i_preq_ready,
    input logic i_out_valid,
    input pass_out_t i_out,
    input logic i_db_freed,
    input logic i_memrd_freed,
    input logic i_memwr_freed,
    input logic i_txrsp_ready,
    input logic i_send_ready
);

  localparam int USED = 4;
  localparam int LINE_BITS = 2;
  localparam logic [2:0] STATE_PASS = 3'd6;

  logic [TRK_ENTRIES-1:0] alloc;
  logic [TRK_ENTRIES-1:0] live;
  logic [TRK_ENTRIES-1:0][2:0] state;
  line_addr_t [TRK_ENTRIES-1:0] line;
  logic [TRK_ENTRIES-1:0] absorb;
  logic [TRK_ENTRIES-1:0] err_flow;
  logic [TRK_ENTRIES-1:0] retire;
  logic [TRK_ENTRIES-1:0] has_next;
  trk_id_t [TRK_ENTRIES-1:0] next;

  ehn_tracker_order_probe u_probe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_node_id    (i_node_id),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc      (i_alloc),
      .i_irsp_valid (i_irsp_valid),
      .i_irsp       (i_irsp),
      .i_vb_valid   (i_vb_valid),
      .i_vb_addr    (i_vb_addr),
      .i_vb_freed   (i_vb_freed),
      .i_pres_ready (i_pres_ready),
      .i_preq_ready (i_preq_ready),
      .i_out_valid  (i_out_valid),
      .i_out        (i_out),
      .i_db_freed   (i_db_freed),
      .i_memrd_freed(i_memrd_freed),
      .i_memwr_freed(i_memwr_freed),
      .i_txrsp_ready(i_txrsp_ready),
      .i_send_ready (i_send_ready),
      .o_alloc      (alloc),
      .o_live       (live),
      .o_state      (state),
      .o_line       (line),
      .o_absorb     (absorb),
      .o_err_flow   (err_flow),
      .o_retire     (retire),
      .o_has_next   (has_next),
      .o_next       (next)
  );

  logic chain_start;

  ehn_tracker_order_fv #(
      .ENTRIES(USED)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc      (alloc[USED-1:0]),
      .i_live       (live[USED-1:0]),
      .i_state      (state[USED-1:0]),
      .i_line       (line[USED-1:0]),
      .i_absorb     (absorb[USED-1:0]),
      .i_err_flow   (err_flow[USED-1:0]),
      .i_retire     (retire[USED-1:0]),
      .i_has_next   (has_next[USED-1:0]),
      .i_next       (next[USED-1:0]),
      .o_chain_start(chain_start),
      .o_chain_wake ()
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Hold the environment to legal and small traffic. Outcomes arrive only for
  // an entry in its pass and expect no event, which the inputs tied off in the
  // probe could not deliver. Requests need no CompAck, and the watchdog is off.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_alloc_valid || live[USED-1:0] != '1);
    assume (line_of(i_alloc.addr) < line_addr_t'(1 << LINE_BITS));
    assume (!i_alloc.exp_comp_ack);
    assume (i_cfg.wdog_limit == '0);
    assume (!i_out_valid || (32'(i_out.trk) < USED && state[i_out.trk] == STATE_PASS));
    assume (!i_out.exp_snoop && !i_out.exp_mem && !i_out.exp_wdata && !i_out.exp_monitor &&
            !i_out.exp_alu && !i_out.exp_slc);
    assume (!i_out.then_result && !i_out.then_compdata && !i_out.has_line && !i_out.has_operand);
  end

  // Entries above the used ones stay free
  always_comb begin
    if (started_r && i_rst_n) begin
      f_unused_free : assert (live[TRK_ENTRIES-1:USED] == '0);
    end
  end

  // Reach a chained entry that starts behind a retired one
  always_comb begin
    if (started_r && i_rst_n) begin
      c_chain_start : cover (chain_start);
    end
  end

endmodule
`endif
