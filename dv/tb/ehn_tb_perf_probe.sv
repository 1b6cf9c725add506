// Stall and occupancy counters

module ehn_tb_perf_probe
  import ehn_pkg::*;
#(
    parameter int SF_SET_W  = 12,
    parameter int SLC_SET_W = 11
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tag pipe issue
    input logic i_init_done,
    input logic i_pres_valid,
    input logic i_pres_go,
    input line_addr_t i_pres_addr,
    input logic i_preq_valid,
    input logic i_preq_go,
    input pass_kind_e i_preq_kind,
    input line_addr_t i_preq_addr,
    input logic i_vpass_valid,
    input logic i_vpass_go,
    input logic i_maint_valid,
    input logic i_maint_go,
    input logic i_snpq_block,
    input logic [4:0] i_stage_live,
    input logic [4:0][SF_SET_W-1:0] i_stage_sf_set,
    input logic [4:0][SLC_SET_W-1:0] i_stage_slc_set,
    input logic i_sf_wr,
    input logic i_slc_wr,
    input logic [1:0] i_wr_bank,

    // Tag pipe outcome
    input logic i_out_valid,
    input pass_out_t i_out,
    input logic [2:0] i_dq_count,
    input logic i_dcmd_valid,
    input logic i_dcmd_ready,

    // Tracker
    input logic [63:0] i_live,
    input logic [63:0] i_req_ready,
    input logic [63:0] i_replay_ready,
    input logic [63:0] i_result_ready,

    // SLC data banks
    input logic [3:0] i_slc_queue_count,
    input logic i_slc_head_valid,
    input logic i_slc_issue,
    input logic i_slc_head_write,
    input logic i_slc_fetch_have,
    input logic i_slc_hazard,
    input logic i_slc_in_flight_full,
    input logic [3:0] i_slc_bank_busy,
    input logic [1:0] i_slc_head_bank,
    input logic i_slc_wb_valid,
    input logic [1:0] i_slc_wb_bank,
    input logic [3:0] i_slc_bank_access,
    input logic [1:0] i_slc_dbwr_valid,
    input logic [1:0] i_slc_dbwr_ready,
    input logic i_slc_dbrd_valid,
    input logic i_slc_dbrd_ready,

    // Data buffer send path
    input logic i_tsend_valid,
    input logic i_tsend_ready,
    input logic i_msend_valid,
    input logic i_msend_ready,
    input logic i_port_busy,
    input logic i_merge_rd,
    input logic i_slc_rd_grant,
    input logic [1:0] i_inbound_wr,
    input logic i_txdat_valid,
    input logic i_txdat_ready,
    input dat_op_e i_txdat_opcode
);

  import "DPI-C" context function void ehn_tb_perf_register();

  export "DPI-C" function ehn_tb_perf_count;

  localparam int COUNTS = 64;

  longint unsigned count_r[COUNTS];

  logic pres_bank;
  logic preq_bank;
  logic pres_same;
  logic preq_same;

  // Find which hold applies to each offered pass
  always_comb begin
    pres_same = 1'b0;
    preq_same = 1'b0;
    for (int st = 0; st < 5; st++) begin
      if (i_stage_live[st] && (i_stage_sf_set[st] == i_pres_addr[SF_SET_W-1:0] ||
                               i_stage_slc_set[st] == i_pres_addr[SLC_SET_W-1:0]))
        pres_same = 1'b1;
      if (i_stage_live[st] && (i_stage_sf_set[st] == i_preq_addr[SF_SET_W-1:0] ||
                               i_stage_slc_set[st] == i_preq_addr[SLC_SET_W-1:0]))
        preq_same = 1'b1;
    end
    pres_bank = (i_sf_wr || i_slc_wr) && (i_wr_bank == i_pres_addr[1:0]);
    preq_bank = (i_sf_wr || i_slc_wr) && (i_wr_bank == i_preq_addr[1:0]);
  end

  function automatic longint unsigned ones(input logic [63:0] value);
    return longint'($countones(value));
  endfunction

  // Count every cycle after the initialization walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < COUNTS; i++) count_r[i] <= 0;
    end else if (i_init_done) begin
      count_r[0] <= count_r[0] + 1;

      // Passes by kind
      if (i_pres_go) count_r[1] <= count_r[1] + 1;
      if (i_preq_go && i_preq_kind == PASS_REQUEST) count_r[2] <= count_r[2] + 1;
      if (i_preq_go && i_preq_kind == PASS_REPLAY) count_r[3] <= count_r[3] + 1;
      if (i_vpass_go) count_r[4] <= count_r[4] + 1;
      if (i_maint_go) count_r[5] <= count_r[5] + 1;
      if (!i_pres_go && !i_preq_go && !i_vpass_go && !i_maint_go) count_r[6] <= count_r[6] + 1;
      if (!i_pres_valid && !i_preq_valid && !i_vpass_valid && !i_maint_valid)
        count_r[7] <= count_r[7] + 1;

      // S1 holds of the result offer
      if (i_pres_valid && !i_pres_go) begin
        if (pres_same) count_r[8] <= count_r[8] + 1;
        else if (pres_bank) count_r[9] <= count_r[9] + 1;
        else if (i_snpq_block) count_r[10] <= count_r[10] + 1;
        else count_r[11] <= count_r[11] + 1;
      end

      // S1 holds of the request or replay offer
      if (i_preq_valid && !i_preq_go) begin
        if (preq_same) count_r[12] <= count_r[12] + 1;
        else if (preq_bank) count_r[13] <= count_r[13] + 1;
        else if (i_snpq_block) count_r[14] <= count_r[14] + 1;
        else count_r[15] <= count_r[15] + 1;
      end

      // Outcomes: victim-buffer waits and replays by the resource lacked
      if (i_out_valid && i_out.vb_wait) count_r[16] <= count_r[16] + 1;
      if (i_out_valid && i_out.replay) begin
        count_r[17] <= count_r[17] + 1;
        if (i_out.lack[LACK_VB]) count_r[18] <= count_r[18] + 1;
        if (i_out.lack[LACK_DB]) count_r[19] <= count_r[19] + 1;
        if (i_out.lack[LACK_MEMRD]) count_r[20] <= count_r[20] + 1;
        if (i_out.lack[LACK_MEMWR]) count_r[21] <= count_r[21] + 1;
        if (i_out.lack == '0) count_r[22] <= count_r[22] + 1;
      end
      if (i_out_valid) count_r[23] <= count_r[23] + 1;

      // Tracker occupancy and ready entries, summed over cycles
      count_r[24] <= count_r[24] + ones(i_live);
      count_r[25] <= count_r[25] + ones(i_req_ready);
      count_r[26] <= count_r[26] + ones(i_replay_ready);
      count_r[27] <= count_r[27] + ones(i_result_ready);
      if (ones(i_live) > count_r[28]) count_r[28] <= ones(i_live);

      // SLC command queues and data banks
      count_r[29] <= count_r[29] + longint'(i_dq_count);
      count_r[30] <= count_r[30] + longint'(i_slc_queue_count);
      if (i_dcmd_valid) count_r[31] <= count_r[31] + 1;
      if (!i_dcmd_ready) count_r[32] <= count_r[32] + 1;
      if (i_slc_issue) count_r[33] <= count_r[33] + 1;
      count_r[34] <= count_r[34] + ones(64'(i_slc_bank_access));
      if (i_slc_wb_valid && i_slc_bank_access[i_slc_wb_bank]) count_r[35] <= count_r[35] + 1;
      if (i_slc_head_valid && !i_slc_issue) begin
        if (i_slc_head_write && !i_slc_fetch_have) count_r[36] <= count_r[36] + 1;
        else if (i_slc_hazard) count_r[37] <= count_r[37] + 1;
        else if (i_slc_in_flight_full) count_r[38] <= count_r[38] + 1;
        else if (i_slc_bank_busy[i_slc_head_bank]) count_r[39] <= count_r[39] + 1;
        else count_r[40] <= count_r[40] + 1;
      end
      if (i_slc_dbwr_valid != '0 && (i_slc_dbwr_valid & ~i_slc_dbwr_ready) != '0)
        count_r[41] <= count_r[41] + 1;
      if (i_slc_dbrd_valid && !i_slc_dbrd_ready) count_r[42] <= count_r[42] + 1;

      // Data-buffer send path
      if (i_tsend_valid) count_r[43] <= count_r[43] + 1;
      if (i_tsend_valid && !i_tsend_ready) begin
        if (i_port_busy) count_r[44] <= count_r[44] + 1;
        else count_r[45] <= count_r[45] + 1;
      end
      if (i_msend_valid && !i_msend_ready) count_r[46] <= count_r[46] + 1;
      if (i_merge_rd) count_r[47] <= count_r[47] + 1;
      if (i_slc_rd_grant) count_r[48] <= count_r[48] + 1;
      count_r[49] <= count_r[49] + ones(64'(i_inbound_wr));
      count_r[50] <= count_r[50] + ones(64'(i_slc_dbwr_valid & i_slc_dbwr_ready));

      // Outbound DAT
      if (i_txdat_valid && !i_txdat_ready) count_r[51] <= count_r[51] + 1;
      if (i_txdat_valid && i_txdat_ready) begin
        if (i_txdat_opcode == DAT_COMP_DATA) count_r[52] <= count_r[52] + 1;
        else if (i_txdat_opcode == DAT_NON_COPY_BACK_WR_DATA) count_r[53] <= count_r[53] + 1;
        else count_r[54] <= count_r[54] + 1;
      end
      if (!i_txdat_valid) count_r[55] <= count_r[55] + 1;
    end
  end

  // Read one counter
  function automatic longint ehn_tb_perf_count(input int index);
    return longint'(count_r[index]);
  endfunction

  // Give the testbench this scope
  initial ehn_tb_perf_register();

endmodule

bind ehn_top ehn_tb_perf_probe #(
    .SF_SET_W ($clog2(SF_SETS)),
    .SLC_SET_W($clog2(SLC_SETS))
) u_tb_perf_probe (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_init_done         (u_tagpipe.o_init_done),
    .i_pres_valid        (u_tagpipe.i_pres_valid),
    .i_pres_go           (u_tagpipe.u_issue.pres_go),
    .i_pres_addr         (u_tagpipe.i_pres.addr),
    .i_preq_valid        (u_tagpipe.i_preq_valid),
    .i_preq_go           (u_tagpipe.u_issue.preq_go),
    .i_preq_kind         (u_tagpipe.i_preq.kind),
    .i_preq_addr         (u_tagpipe.i_preq.addr),
    .i_vpass_valid       (u_tagpipe.i_vpass_valid),
    .i_vpass_go          (u_tagpipe.u_issue.vpass_go),
    .i_maint_valid       (u_tagpipe.i_maint_valid),
    .i_maint_go          (u_tagpipe.u_issue.maint_go),
    .i_snpq_block        (u_tagpipe.u_issue.snpq_block),
    .i_stage_live        (u_tagpipe.u_issue.stage_live),
    .i_stage_sf_set      (u_tagpipe.u_issue.stage_sf_set),
    .i_stage_slc_set     (u_tagpipe.u_issue.stage_slc_set),
    .i_sf_wr             (u_tagpipe.o_sf_wr_valid),
    .i_slc_wr            (u_tagpipe.o_slc_wr_valid),
    .i_wr_bank           (u_tagpipe.s6_addr_r[1:0]),
    .i_out_valid         (u_tagpipe.o_out_valid),
    .i_out               (u_tagpipe.o_out),
    .i_dq_count          (u_tagpipe.dq_count),
    .i_dcmd_valid        (u_tagpipe.o_slc_dcmd_valid),
    .i_dcmd_ready        (u_tagpipe.i_slc_dcmd_ready),
    .i_live              (u_tracker.live),
    .i_req_ready         (u_tracker.req_ready),
    .i_replay_ready      (u_tracker.replay_ready),
    .i_result_ready      (u_tracker.result_ready),
    .i_slc_queue_count   (u_slc.u_data.queue_count),
    .i_slc_head_valid    (u_slc.u_data.head_valid),
    .i_slc_issue         (u_slc.u_data.issue),
    .i_slc_head_write    (u_slc.u_data.head_write),
    .i_slc_fetch_have    (u_slc.u_data.fetched_r != 0),
    .i_slc_hazard        (u_slc.u_data.hazard),
    .i_slc_in_flight_full(u_slc.u_data.in_flight_full),
    .i_slc_bank_busy     (u_slc.u_data.bank_busy_r),
    .i_slc_head_bank     (u_slc.u_data.head_bank),
    .i_slc_wb_valid      (u_slc.u_data.wb_valid_r),
    .i_slc_wb_bank       (u_slc.u_data.wb_bank_r),
    .i_slc_bank_access   (u_slc.u_data.bank_access),
    .i_slc_dbwr_valid    (u_slc.u_data.o_dbwr_valid),
    .i_slc_dbwr_ready    (u_slc.u_data.i_dbwr_ready),
    .i_slc_dbrd_valid    (u_slc.u_data.o_dbrd_valid),
    .i_slc_dbrd_ready    (u_slc.u_data.i_dbrd_ready),
    .i_tsend_valid       (u_databuf.u_tx.i_tsend_valid),
    .i_tsend_ready       (u_databuf.u_tx.o_tsend_ready),
    .i_msend_valid       (u_databuf.u_tx.i_msend_valid),
    .i_msend_ready       (u_databuf.u_tx.o_msend_ready),
    .i_port_busy         (u_databuf.u_tx.i_port_busy),
    .i_merge_rd          (u_databuf.merge_rd_valid),
    .i_slc_rd_grant      (u_databuf.slc_rd_grant),
    .i_inbound_wr        (u_databuf.inbound_wr),
    .i_txdat_valid       (u_databuf.u_tx.o_txdat_valid),
    .i_txdat_ready       (u_databuf.u_tx.i_txdat_ready),
    .i_txdat_opcode      (u_databuf.u_tx.o_txdat.opcode)
);
