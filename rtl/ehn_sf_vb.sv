// Snoop-filter victim buffer

module ehn_sf_vb
  import ehn_pkg::*;
#(
    localparam int WDOG_W = 12
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [WDOG_W-1:0] i_wdog_limit,
    output logic o_avail,
    output vb_id_t o_alloc_idx,
    output owner_t o_alloc_owner,
    input logic i_alloc_valid,
    input vb_alloc_t i_alloc,
    output logic [VB_ENTRIES-1:0] o_valid,
    output line_addr_t [VB_ENTRIES-1:0] o_addr,
    output logic [VB_ENTRIES-1:0] o_freed,
    output logic o_snp_valid,
    output snp_cmd_t o_snp,
    input logic i_snp_ready,
    input logic i_snp_done_valid,
    input snp_done_t i_snp_done,
    output logic o_vpass_valid,
    output vb_pass_t o_vpass,
    input logic i_vpass_ready,
    input logic i_done_valid,
    input vb_id_t i_done_idx,
    input logic i_done_slc,
    input logic i_slc_done_valid,
    input slc_ddone_t i_slc_done,
    output logic o_free_valid,
    output db_line_t o_free_line,
    output logic o_abort_valid,
    output owner_t o_abort_owner,
    input logic i_absorb_clear,
    output logic [VB_TXN_IDS-1:0] o_absorbed,
    output line_addr_t [VB_TXN_IDS-1:0] o_absorb_addr,
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic o_idle
);

  localparam int TICK_W = 8;

  // Entry phases
  typedef enum logic [2:0] {
    VB_SNOOP  = 3'd0,
    VB_GATHER = 3'd1,
    VB_PASS   = 3'd2,
    VB_WRITE  = 3'd3,
    VB_FREE   = 3'd4,
    VB_SLC    = 3'd5,
    VB_PASS_PTL = 3'd6
  } vb_phase_e;

  typedef logic [VB_ENTRIES-1:0] vb_mask_t;
  typedef logic [VB_TXN_IDS-1:0] id_mask_t;

  // Snoop owner of an entry under one of its two TxnIDs
  function automatic owner_t owner_of(input logic alt, input vb_id_t index);
    return owner_t'(TRK_ENTRIES) + owner_t'({alt, index});
  endfunction

  // Lowest set bit of a mask, with its index
  function automatic vb_id_t first_index(input vb_mask_t mask);
    vb_id_t index;
    index = '0;
    for (int i = VB_ENTRIES - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = VB_ID_W'(i);
      end
    end
    return index;
  endfunction

  // Entry state
  vb_mask_t valid_r;
  vb_mask_t valid_nxt;
  vb_phase_e [VB_ENTRIES-1:0] phase_r;
  vb_phase_e [VB_ENTRIES-1:0] phase_nxt;
  line_addr_t [VB_ENTRIES-1:0] addr_r;
  rnf_vec_t [VB_ENTRIES-1:0] presence_r;
  rnf_idx_t [VB_ENTRIES-1:0] owner_r;
  sf_state_e [VB_ENTRIES-1:0] state_r;
  db_line_t [VB_ENTRIES-1:0] line_r;
  vb_mask_t data_pd_r;
  vb_mask_t data_pd_nxt;
  rnf_idx_t [VB_ENTRIES-1:0] data_src_r;

  // TxnID choice per entry, and the IDs held by absorbing records
  vb_mask_t alt_r;
  vb_mask_t alt_nxt;
  vb_mask_t alt_held;
  vb_mask_t open_slot;
  id_mask_t absorbed_r;
  id_mask_t absorbed_nxt;
  line_addr_t [VB_TXN_IDS-1:0] absorb_addr_r;
  vb_mask_t absorb_want;
  vb_id_t absorb_idx;
  logic absorb;
  logic absorb_wr_r;
  logic [VB_ID_W:0] absorb_slot_r;
  vb_id_t absorb_entry_r;
  id_mask_t absorb_pending;
  logic abort_valid_r;
  owner_t abort_owner_r;

  // Watchdog
  logic [TICK_W-1:0] tick_count_r;
  logic tick;
  logic [VB_ENTRIES-1:0][WDOG_W-1:0] wdog_r;
  logic [VB_ENTRIES-1:0][WDOG_W-1:0] wdog_nxt;
  vb_mask_t expired_r;
  vb_mask_t expired_nxt;
  vb_mask_t report_r;
  vb_mask_t report_nxt;

  // Selections
  vb_mask_t snoop_want;
  vb_mask_t pass_want;
  vb_mask_t free_want;
  logic snp_hold_r;
  vb_id_t snp_hold_idx_r;
  vb_id_t snp_idx;
  logic pass_offer_r;
  vb_id_t pass_offer_idx_r;
  vb_id_t pass_idx;
  vb_id_t free_idx;
  vb_id_t report_idx;
  logic snp_fire;
  logic pass_fire;
  logic done_hit;
  vb_id_t done_idx;
  vb_mask_t freed_nxt;
  vb_mask_t freed_r;
  logic free_valid_r;
  db_line_t free_line_r;
  logic err_valid_r;
  err_rpt_t err_r;

  // Allocation takes the lowest free entry whose next TxnID no record holds
  always_comb begin
    for (int i = 0; i < VB_ENTRIES; i++) begin
      alt_held[i]  = absorbed_r[{alt_r[i], vb_id_t'(i)}];
      open_slot[i] = !valid_r[i] && !alt_held[i];
    end
  end

  assign o_avail = |open_slot;
  assign o_alloc_idx = first_index(open_slot);
  assign o_alloc_owner = owner_of(alt_r[o_alloc_idx], o_alloc_idx);

  // Work lists
  always_comb begin
    for (int i = 0; i < VB_ENTRIES; i++) begin
      snoop_want[i] = valid_r[i] && phase_r[i] == VB_SNOOP;
      pass_want[i]  = valid_r[i] && (phase_r[i] inside {VB_PASS, VB_PASS_PTL});
      free_want[i]  = valid_r[i] && phase_r[i] == VB_FREE;
    end
  end

  // Back-invalidation snoop, held until taken
  assign snp_idx = snp_hold_r ? snp_hold_idx_r : first_index(snoop_want);
  assign o_snp_valid = snp_hold_r || (|snoop_want);
  assign snp_fire = o_snp_valid && i_snp_ready;

  always_comb begin
    o_snp = '0;
    o_snp.owner = owner_of(alt_r[snp_idx], snp_idx);
    o_snp.addr = addr_r[snp_idx];
    o_snp.opcode = SNP_CLEAN_INVALID;
    o_snp.targets = presence_r[snp_idx];
    o_snp.ret_valid = 1'b0;
    o_snp.ret_rn = owner_r[snp_idx];
  end

  // Victim pass for dirty data, held until taken. The pass is picked a cycle
  // before it is offered, because the tag pipe's issue grant waits on it.
  assign pass_idx = pass_offer_idx_r;
  assign o_vpass_valid = pass_offer_r;
  assign pass_fire = o_vpass_valid && i_vpass_ready;

  always_comb begin
    o_vpass = '0;
    o_vpass.vb = pass_idx;
    o_vpass.addr = addr_r[pass_idx];
    o_vpass.got_data = 1'b1;
    o_vpass.data_pd = data_pd_r[pass_idx];
    o_vpass.line = line_r[pass_idx];
    o_vpass.owner = data_src_r[pass_idx];
    o_vpass.data_ptl = (phase_r[pass_idx] == VB_PASS_PTL);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_hold_r <= 1'b0;
      snp_hold_idx_r <= '0;
      pass_offer_r <= 1'b0;
      pass_offer_idx_r <= '0;
    end else begin
      snp_hold_r <= o_snp_valid && !i_snp_ready;
      snp_hold_idx_r <= snp_idx;
      if (pass_fire) begin
        pass_offer_r <= 1'b0;
      end else if (!pass_offer_r) begin
        pass_offer_r <= |pass_want;
        pass_offer_idx_r <= first_index(pass_want);
      end
    end
  end

  // Gather results for victim owners. A result for a TxnID that an absorbing
  // record now holds can still leave the gather in the cycle of the abort, and
  // is dropped.
  logic done_owner;

  assign done_owner = i_snp_done_valid && i_snp_done.owner >= OWNER_W'(TRK_ENTRIES);
  assign done_idx = VB_ID_W'(i_snp_done.owner);
  assign done_hit = done_owner && valid_r[done_idx] && phase_r[done_idx] == VB_GATHER &&
      (i_snp_done.owner == owner_of(
      alt_r[done_idx], done_idx
  ));

  // Absorb one expired entry per cycle that still waits for its snoop responses
  always_comb begin
    for (int i = 0; i < VB_ENTRIES; i++) begin
      absorb_want[i] = valid_r[i] && expired_r[i] && phase_r[i] == VB_GATHER &&
          !(done_hit && done_idx == vb_id_t'(i));
    end
  end

  assign absorb_idx = first_index(absorb_want);
  assign absorb = |absorb_want;

  // Free one clean entry's line per cycle
  assign free_idx = first_index(free_want);

  // Find the entry whose line the SLC has now written. The line is named by
  // its data-buffer line, which only that entry holds.
  vb_mask_t slc_hit;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_slc_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_slc_done = ^{i_slc_done.trk, i_slc_done.set, i_slc_done.way, i_slc_done.addr,
                             i_slc_done.bad, i_slc_done.corrected};

  always_comb begin
    for (int i = 0; i < VB_ENTRIES; i++) begin
      slc_hit[i] = i_slc_done_valid && (i_slc_done.op == SLC_DCMD_WRITE) && !i_slc_done.trk_valid &&
          valid_r[i] && (phase_r[i] == VB_SLC) && (i_slc_done.line == line_r[i]);
    end
  end

  // Watchdog tick every 256 cycles
  assign tick = &tick_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
    end else begin
      tick_count_r <= tick_count_r + 1'b1;
    end
  end

  // Entry updates
  always_comb begin
    valid_nxt = valid_r;
    phase_nxt = phase_r;
    data_pd_nxt = data_pd_r;
    wdog_nxt = wdog_r;
    expired_nxt = expired_r;
    report_nxt = report_r;
    alt_nxt = alt_r;
    absorbed_nxt = i_absorb_clear ? '0 : absorbed_r;

    // Report entries that the clear opens as freed, so that a request waiting
    // for a victim entry is woken even though no entry was released
    freed_nxt = i_absorb_clear ? (alt_held & ~valid_r) : '0;

    // Count watchdog ticks and log each expired entry once. An entry that expires
    // after its victim pass was issued is kept, because the tag pipe still holds it.
    for (int i = 0; i < VB_ENTRIES; i++) begin
      if (tick && valid_r[i] && wdog_r[i] != '1) begin
        wdog_nxt[i] = wdog_r[i] + 1'b1;
      end
      if (valid_r[i] && !expired_r[i] && i_wdog_limit != '0 && wdog_r[i] >= i_wdog_limit) begin
        expired_nxt[i] = 1'b1;
        report_nxt[i]  = 1'b1;
      end
    end
    if (|report_r) begin
      report_nxt[report_idx] = 1'b0;
    end

    if (snp_fire) begin
      phase_nxt[snp_idx] = VB_GATHER;
    end

    if (done_hit) begin
      if (i_snp_done.result.got_data && i_snp_done.result.data_pd) begin
        phase_nxt[done_idx]   = i_snp_done.result.data_ptl ? VB_PASS_PTL : VB_PASS;
        data_pd_nxt[done_idx] = 1'b1;
      end else begin
        phase_nxt[done_idx] = VB_FREE;
      end
    end

    if (pass_fire) begin
      phase_nxt[pass_idx] = VB_WRITE;
    end

    // Hand the TxnID to a record and free the entry and its line, so the
    // entry's next occupant snoops under the other ID
    if (absorb) begin
      phase_nxt[absorb_idx] = VB_FREE;
      alt_nxt[absorb_idx] = !alt_r[absorb_idx];
      absorbed_nxt[{alt_r[absorb_idx], absorb_idx}] = 1'b1;
    end

    // A victim pass that wrote the line into the SLC keeps the entry and its
    // line until the SLC has read the line, then frees both as a clean entry
    if (i_done_valid && i_done_slc) begin
      phase_nxt[i_done_idx] = VB_SLC;
    end else if (i_done_valid) begin
      valid_nxt[i_done_idx] = 1'b0;
      freed_nxt[i_done_idx] = 1'b1;
    end

    for (int i = 0; i < VB_ENTRIES; i++) begin
      if (slc_hit[i]) begin
        phase_nxt[i] = VB_FREE;
      end
    end

    if (|free_want) begin
      valid_nxt[free_idx] = 1'b0;
      freed_nxt[free_idx] = 1'b1;
    end

    // A victim with no holder has nothing to snoop
    if (i_alloc_valid) begin
      valid_nxt[o_alloc_idx] = 1'b1;
      phase_nxt[o_alloc_idx] = (i_alloc.presence == '0) ? VB_FREE : VB_SNOOP;
      data_pd_nxt[o_alloc_idx] = 1'b0;
      wdog_nxt[o_alloc_idx] = '0;
      expired_nxt[o_alloc_idx] = 1'b0;
      report_nxt[o_alloc_idx] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      phase_r <= '{default: VB_SNOOP};
      data_pd_r <= '0;
      wdog_r <= '0;
      expired_r <= '0;
      report_r <= '0;
      alt_r <= '0;
      absorbed_r <= '0;
      abort_valid_r <= 1'b0;
      abort_owner_r <= '0;
      freed_r <= '0;
      free_valid_r <= 1'b0;
    end else begin
      alt_r <= alt_nxt;
      absorbed_r <= absorbed_nxt;
      abort_valid_r <= absorb;
      abort_owner_r <= owner_of(alt_r[absorb_idx], absorb_idx);
      valid_r <= valid_nxt;
      phase_r <= phase_nxt;
      data_pd_r <= data_pd_nxt;
      wdog_r <= wdog_nxt;
      expired_r <= expired_nxt;
      report_r <= report_nxt;
      freed_r <= freed_nxt;
      free_valid_r <= |free_want;
    end
  end

  // Entry payload
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      addr_r[o_alloc_idx] <= i_alloc.addr;
      presence_r[o_alloc_idx] <= i_alloc.presence;
      owner_r[o_alloc_idx] <= i_alloc.owner;
      state_r[o_alloc_idx] <= i_alloc.state;
      line_r[o_alloc_idx] <= i_alloc.line;
    end
    if (done_hit) begin
      data_src_r[done_idx] <= i_snp_done.result.data_src;
    end
    if (|free_want) begin
      free_line_r <= line_r[free_idx];
    end
    if (absorb_wr_r) begin
      absorb_addr_r[absorb_slot_r] <= addr_r[absorb_entry_r];
    end
  end

  // Write a record's address a cycle after its absorb, from registers, to keep the
  // wide record write off the gather result path. The entry keeps its address
  // meanwhile, since it is freed no earlier than the cycle after the absorb.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      absorb_wr_r <= 1'b0;
    end else begin
      absorb_wr_r <= absorb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (absorb) begin
      absorb_slot_r  <= {alt_r[absorb_idx], absorb_idx};
      absorb_entry_r <= absorb_idx;
    end
  end

  // Show a record only once its address is written
  always_comb begin
    absorb_pending = '0;
    if (absorb_wr_r) begin
      absorb_pending[absorb_slot_r] = 1'b1;
    end
  end

  // Report one expired entry per cycle
  assign report_idx = first_index(report_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= |report_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|report_r) begin
      err_r.sev <= ERR_SEV_UNCORR;
      err_r.addr <= {addr_r[report_idx], LINE_OFF_W'(0)};
      err_r.info <= {
        6'b0,
        state_r[report_idx],
        3'b0,
        owner_r[report_idx],
        5'b0,
        (phase_r[report_idx] == VB_PASS_PTL) ? VB_PASS : phase_r[report_idx],
        TXN_VB_BASE + TXN_ID_W'({alt_r[report_idx], report_idx})
      };
    end
  end

  // Outputs
  assign o_valid = valid_r;
  assign o_addr = addr_r;
  assign o_freed = freed_r;
  assign o_free_valid = free_valid_r;
  assign o_free_line = free_line_r;
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_abort_valid = abort_valid_r;
  assign o_abort_owner = abort_owner_r;
  assign o_absorbed = absorbed_r & ~absorb_pending;
  assign o_absorb_addr = absorb_addr_r;
  assign o_idle = (valid_r == '0) && !abort_valid_r;

  // Assertions
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_avail)
  else $error("victim allocated with no free entry");

  a_done_in_gather :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   done_owner && !done_hit |-> absorbed_r[i_snp_done.owner[VB_ID_W:0]])
  else $error("gather done for a victim entry that is not gathering");

  a_alloc_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !absorbed_r[{
    alt_r[o_alloc_idx], o_alloc_idx
  }])
  else $error("victim entry allocated under a TxnID that a record holds");

  a_vb_done_in_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_done_valid |-> valid_r[i_done_idx] && phase_r[i_done_idx] == VB_WRITE)
  else $error("victim pass done for an entry that is not writing");

  a_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_snp_valid && !i_snp_ready |=> o_snp_valid && $stable(
      o_snp
  ));

  a_vpass_offer_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_vpass_valid |-> valid_r[pass_idx] && pass_want[pass_idx]);

  a_vpass_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_vpass_valid && !i_vpass_ready |=> o_vpass_valid && $stable(
      o_vpass
  ));

  a_absorb_entry_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   absorb_wr_r |-> valid_r[absorb_entry_r] && phase_r[absorb_entry_r] == VB_FREE);

  a_slc_done_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slc_hit));

  a_no_free_and_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_done_valid && (|free_want) |-> i_done_idx != free_idx);

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_alloc_valid, i_snp_ready, i_snp_done_valid, i_vpass_ready, i_done_valid, i_slc_done_valid}
  ));

endmodule
