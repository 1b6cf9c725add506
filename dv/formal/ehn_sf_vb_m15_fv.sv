// Victim buffer against its mutant M15

module ehn_sf_vb_m15_fv
  import ehn_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic       [11:0] i_wdog_limit,
    input logic              i_alloc_valid,
    input vb_alloc_t         i_alloc,
    input logic              i_snp_ready,
    input logic              i_snp_done_valid,
    input snp_done_t         i_snp_done,
    input logic              i_vpass_ready,
    input logic              i_done_valid,
    input vb_id_t            i_done_idx,
    input logic              i_done_slc,
    input logic              i_slc_done_valid,
    input slc_ddone_t        i_slc_done,
    input logic              i_absorb_clear
);

  localparam int PHASE_W = 3;
  localparam int WDOG_W = 12;
  localparam int TICK_W = 8;

  // Outputs of each copy
  typedef struct packed {
    logic avail;
    vb_id_t alloc_idx;
    owner_t alloc_owner;
    logic [VB_ENTRIES-1:0] valid;
    line_addr_t [VB_ENTRIES-1:0] addr;
    logic [VB_ENTRIES-1:0] freed;
    logic snp_valid;
    snp_cmd_t snp;
    logic vpass_valid;
    vb_pass_t vpass;
    logic free_valid;
    db_line_t free_line;
    logic abort_valid;
    owner_t abort_owner;
    logic [VB_TXN_IDS-1:0] absorbed;
    line_addr_t [VB_TXN_IDS-1:0] absorb_addr;
    logic err_valid;
    err_rpt_t err;
    logic idle;
  } vb_out_t;

  vb_out_t gold;
  vb_out_t mutant;

  ehn_sf_vb u_gold (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wdog_limit    (i_wdog_limit),
      .o_avail         (gold.avail),
      .o_alloc_idx     (gold.alloc_idx),
      .o_alloc_owner   (gold.alloc_owner),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc         (i_alloc),
      .o_valid         (gold.valid),
      .o_addr          (gold.addr),
      .o_freed         (gold.freed),
      .o_snp_valid     (gold.snp_valid),
      .o_snp           (gold.snp),
      .i_snp_ready     (i_snp_ready),
      .i_snp_done_valid(i_snp_done_valid),
      .i_snp_done      (i_snp_done),
      .o_vpass_valid   (gold.vpass_valid),
      .o_vpass         (gold.vpass),
      .i_vpass_ready   (i_vpass_ready),
      .i_done_valid    (i_done_valid),
      .i_done_idx      (i_done_idx),
      .i_done_slc      (i_done_slc),
      .i_slc_done_valid(i_slc_done_valid),
      .i_slc_done      (i_slc_done),
      .o_free_valid    (gold.free_valid),
      .o_free_line     (gold.free_line),
      .o_abort_valid   (gold.abort_valid),
      .o_abort_owner   (gold.abort_owner),
      .i_absorb_clear  (i_absorb_clear),
      .o_absorbed      (gold.absorbed),
      .o_absorb_addr   (gold.absorb_addr),
      .o_err_valid     (gold.err_valid),
      .o_err           (gold.err),
      .o_idle          (gold.idle)
  );

  ehn_sf_vb_m15 u_mutant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wdog_limit    (i_wdog_limit),
      .o_avail         (mutant.avail),
      .o_alloc_idx     (mutant.alloc_idx),
      .o_alloc_owner   (mutant.alloc_owner),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc         (i_alloc),
      .o_valid         (mutant.valid),
      .o_addr          (mutant.addr),
      .o_freed         (mutant.freed),
      .o_snp_valid     (mutant.snp_valid),
      .o_snp           (mutant.snp),
      .i_snp_ready     (i_snp_ready),
      .i_snp_done_valid(i_snp_done_valid),
      .i_snp_done      (i_snp_done),
      .o_vpass_valid   (mutant.vpass_valid),
      .o_vpass         (mutant.vpass),
      .i_vpass_ready   (i_vpass_ready),
      .i_done_valid    (i_done_valid),
      .i_done_idx      (i_done_idx),
      .i_done_slc      (i_done_slc),
      .i_slc_done_valid(i_slc_done_valid),
      .i_slc_done      (i_slc_done),
      .o_free_valid    (mutant.free_valid),
      .o_free_line     (mutant.free_line),
      .o_abort_valid   (mutant.abort_valid),
      .o_abort_owner   (mutant.abort_owner),
      .i_absorb_clear  (i_absorb_clear),
      .o_absorbed      (mutant.absorbed),
      .o_absorb_addr   (mutant.absorb_addr),
      .o_err_valid     (mutant.err_valid),
      .o_err           (mutant.err),
      .o_idle          (mutant.idle)
  );

  // Registers of each copy. The proof script ties these wires to both copies
  // after flattening.
  typedef struct packed {
    logic [VB_ENTRIES-1:0] valid;
    logic [VB_ENTRIES-1:0][PHASE_W-1:0] phase;
    logic [VB_ENTRIES-1:0] data_pd;
    logic [VB_ENTRIES-1:0][WDOG_W-1:0] wdog;
    logic [VB_ENTRIES-1:0] expired;
    logic [VB_ENTRIES-1:0] report;
    logic [VB_ENTRIES-1:0] alt;
    logic [VB_TXN_IDS-1:0] absorbed;
    logic abort_valid;
    logic [VB_ENTRIES-1:0] freed;
    logic free_valid;
    logic [TICK_W-1:0] tick_count;
    logic snp_hold;
    logic pass_offer;
    logic err_valid;
    line_addr_t [VB_ENTRIES-1:0] addr;
    rnf_vec_t [VB_ENTRIES-1:0] presence;
    rnf_idx_t [VB_ENTRIES-1:0] owner;
    rnf_idx_t [VB_ENTRIES-1:0] data_src;
    sf_state_e [VB_ENTRIES-1:0] state;
    db_line_t [VB_ENTRIES-1:0] line;
    db_line_t free_line;
    err_rpt_t err;
  } vb_regs_t;

  vb_regs_t peek_gold;
  vb_regs_t peek_mutant;
  wire [VB_ENTRIES-1:0] peek_gold_valid;
  wire [VB_ENTRIES-1:0][PHASE_W-1:0] peek_gold_phase;
  wire [VB_ENTRIES-1:0] peek_gold_data_pd;
  wire [VB_ENTRIES-1:0][WDOG_W-1:0] peek_gold_wdog;
  wire [VB_ENTRIES-1:0] peek_gold_expired;
  wire [VB_ENTRIES-1:0] peek_gold_report;
  wire [VB_ENTRIES-1:0] peek_gold_alt;
  wire [VB_TXN_IDS-1:0] peek_gold_absorbed;
  wire peek_gold_abort_valid;
  wire [VB_ENTRIES-1:0] peek_gold_freed;
  wire peek_gold_free_valid;
  wire [TICK_W-1:0] peek_gold_tick_count;
  wire peek_gold_snp_hold;
  wire peek_gold_pass_offer;
  wire peek_gold_err_valid;
  wire line_addr_t [VB_ENTRIES-1:0] peek_gold_addr;
  wire rnf_vec_t [VB_ENTRIES-1:0] peek_gold_presence;
  wire rnf_idx_t [VB_ENTRIES-1:0] peek_gold_owner;
  wire rnf_idx_t [VB_ENTRIES-1:0] peek_gold_data_src;
  wire sf_state_e [VB_ENTRIES-1:0] peek_gold_state;
  wire db_line_t [VB_ENTRIES-1:0] peek_gold_line;
  wire db_line_t peek_gold_free_line;
  wire line_addr_t [VB_TXN_IDS-1:0] peek_gold_absorb_addr;
  wire err_rpt_t peek_gold_err;
  wire [VB_ENTRIES-1:0] peek_mutant_valid;
  wire [VB_ENTRIES-1:0][PHASE_W-1:0] peek_mutant_phase;
  wire [VB_ENTRIES-1:0] peek_mutant_data_pd;
  wire [VB_ENTRIES-1:0][WDOG_W-1:0] peek_mutant_wdog;
  wire [VB_ENTRIES-1:0] peek_mutant_expired;
  wire [VB_ENTRIES-1:0] peek_mutant_report;
  wire [VB_ENTRIES-1:0] peek_mutant_alt;
  wire [VB_TXN_IDS-1:0] peek_mutant_absorbed;
  wire peek_mutant_abort_valid;
  wire [VB_ENTRIES-1:0] peek_mutant_freed;
  wire peek_mutant_free_valid;
  wire [TICK_W-1:0] peek_mutant_tick_count;
  wire peek_mutant_snp_hold;
  wire peek_mutant_pass_offer;
  wire peek_mutant_err_valid;
  wire line_addr_t [VB_ENTRIES-1:0] peek_mutant_addr;
  wire rnf_vec_t [VB_ENTRIES-1:0] peek_mutant_presence;
  wire rnf_idx_t [VB_ENTRIES-1:0] peek_mutant_owner;
  wire rnf_idx_t [VB_ENTRIES-1:0] peek_mutant_data_src;
  wire sf_state_e [VB_ENTRIES-1:0] peek_mutant_state;
  wire db_line_t [VB_ENTRIES-1:0] peek_mutant_line;
  wire db_line_t peek_mutant_free_line;
  wire line_addr_t [VB_TXN_IDS-1:0] peek_mutant_absorb_addr;
  wire err_rpt_t peek_mutant_err;
  wire owner_t peek_gold_abort_owner;
  wire vb_id_t peek_gold_snp_idx;
  wire vb_id_t peek_gold_pass_idx;
  wire owner_t peek_mutant_abort_owner;
  wire vb_id_t peek_mutant_snp_idx;
  wire vb_id_t peek_mutant_pass_idx;
  wire peek_gold_absorb_wr;
  wire [VB_ID_W:0] peek_gold_absorb_slot;
  wire vb_id_t peek_gold_absorb_entry;
  wire peek_mutant_absorb_wr;
  wire [VB_ID_W:0] peek_mutant_absorb_slot;
  wire vb_id_t peek_mutant_absorb_entry;
  logic [VB_TXN_IDS-1:0] absorb_pending;
  logic [VB_TXN_IDS-1:0] absorb_shown;
  logic [VB_TXN_IDS-1:0] absorb_addr_same;
  logic [VB_TXN_IDS-1:0] absorb_record_same;

  assign peek_gold = {
    peek_gold_valid,
    peek_gold_phase,
    peek_gold_data_pd,
    peek_gold_wdog,
    peek_gold_expired,
    peek_gold_report,
    peek_gold_alt,
    peek_gold_absorbed,
    peek_gold_abort_valid,
    peek_gold_freed,
    peek_gold_free_valid,
    peek_gold_tick_count,
    peek_gold_snp_hold,
    peek_gold_pass_offer,
    peek_gold_err_valid,
    peek_gold_addr,
    peek_gold_presence,
    peek_gold_owner,
    peek_gold_data_src,
    peek_gold_state,
    peek_gold_line,
    peek_gold_free_line,
    peek_gold_err
  };

  assign peek_mutant = {
    peek_mutant_valid,
    peek_mutant_phase,
    peek_mutant_data_pd,
    peek_mutant_wdog,
    peek_mutant_expired,
    peek_mutant_report,
    peek_mutant_alt,
    peek_mutant_absorbed,
    peek_mutant_abort_valid,
    peek_mutant_freed,
    peek_mutant_free_valid,
    peek_mutant_tick_count,
    peek_mutant_snp_hold,
    peek_mutant_pass_offer,
    peek_mutant_err_valid,
    peek_mutant_addr,
    peek_mutant_presence,
    peek_mutant_owner,
    peek_mutant_data_src,
    peek_mutant_state,
    peek_mutant_line,
    peek_mutant_free_line,
    peek_mutant_err
  };

  // Start in reset, with both copies in the same power-up state. The record
  // write and the record addresses start free, because a write left over from
  // power-up can land in either copy's records, and only absorbed records are read.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (peek_gold == peek_mutant);
      assume (peek_gold_abort_owner == peek_mutant_abort_owner);
      assume (peek_gold_snp_idx == peek_mutant_snp_idx);
      assume (peek_gold_pass_idx == peek_mutant_pass_idx);
    end
  end

  // Allocate only into a free entry, the rule the tag pipe asserts
  always_comb begin
    assume (!i_alloc_valid || gold.avail);
  end

  // Outputs match, payloads only while their valid is asserted
  always_comb begin
    if (started_r) begin
      f_avail : assert (gold.avail == mutant.avail);
      f_alloc :
      assert (!gold.avail || (gold.alloc_idx == mutant.alloc_idx &&
                                        gold.alloc_owner == mutant.alloc_owner));
      f_entries :
      assert (gold.valid == mutant.valid && gold.addr == mutant.addr && gold.freed == mutant.freed);
      f_snp_valid : assert (gold.snp_valid == mutant.snp_valid);
      f_snp : assert (!gold.snp_valid || gold.snp == mutant.snp);
      f_vpass_valid : assert (gold.vpass_valid == mutant.vpass_valid);
      f_vpass : assert (!gold.vpass_valid || gold.vpass == mutant.vpass);
      f_free : assert (gold.free_valid == mutant.free_valid && gold.free_line == mutant.free_line);
      f_abort_valid : assert (gold.abort_valid == mutant.abort_valid);
      f_abort : assert (!gold.abort_valid || gold.abort_owner == mutant.abort_owner);
      f_absorbed : assert (gold.absorbed == mutant.absorbed);
      f_absorb_addr : assert (&(~gold.absorbed | absorb_addr_same));
      f_err : assert (gold.err_valid == mutant.err_valid && gold.err == mutant.err);
      f_idle : assert (gold.idle == mutant.idle);
    end
  end

  // Reach a cycle in which the copies differ
  always_comb begin
    if (started_r) begin
      c_differs : cover (!gold.snp_valid && gold.snp != mutant.snp);
    end
  end

  // Mark the record slot whose address is written this cycle
  always_comb begin
    absorb_pending = '0;
    if (peek_gold_absorb_wr) begin
      absorb_pending[peek_gold_absorb_slot] = 1'b1;
    end
    absorb_shown = peek_gold_absorbed & ~absorb_pending;
    for (int i = 0; i < VB_TXN_IDS; i++) begin
      absorb_addr_same[i]   = gold.absorb_addr[i] == mutant.absorb_addr[i];
      absorb_record_same[i] = peek_gold_absorb_addr[i] == peek_mutant_absorb_addr[i];
    end
  end

  // Registers match, the held indices and the abort owner only while they are used
  always_comb begin
    if (started_r) begin
      f_regs : assert (peek_gold == peek_mutant);
      f_snp_idx : assert (!peek_gold.snp_hold || peek_gold_snp_idx == peek_mutant_snp_idx);
      f_pass_idx : assert (!peek_gold.pass_offer || peek_gold_pass_idx == peek_mutant_pass_idx);
      f_abort_owner :
      assert (!peek_gold.abort_valid || peek_gold_abort_owner == peek_mutant_abort_owner);
      f_absorb_wr : assert (peek_gold_absorb_wr == peek_mutant_absorb_wr);
      f_absorb_slot :
      assert (!peek_gold_absorb_wr || (peek_gold_absorb_slot == peek_mutant_absorb_slot &&
                                       peek_gold_absorb_entry == peek_mutant_absorb_entry));
      f_absorb_record : assert (&(~absorb_shown | absorb_record_same));
    end
  end

endmodule
