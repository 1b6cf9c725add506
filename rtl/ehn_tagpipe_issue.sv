// Tag-pipe issue stage

module ehn_tagpipe_issue
  import ehn_pkg::*;
  import ehn_tagpipe_pkg::*;
#(
    parameter  int SLC_SETS     = SLC_SETS_FULL,
    parameter  int SF_SETS      = SF_SETS_FULL,
    parameter  int SNPQ_DEPTH   = 8,
    parameter  int DQ_DEPTH     = 4,
    localparam int SLC_SET_W    = $clog2(SLC_SETS),
    localparam int SF_SET_W     = $clog2(SF_SETS),
    localparam int SNPQ_COUNT_W = $clog2(SNPQ_DEPTH + 1),
    localparam int DQ_COUNT_W   = $clog2(DQ_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Passes offered
    input logic i_pres_valid,
    input pass_req_t i_pres,
    output logic o_pres_ready,
    input logic i_preq_valid,
    input pass_req_t i_preq,
    output logic o_preq_ready,
    input logic i_vpass_valid,
    input vb_pass_t i_vpass,
    output logic o_vpass_ready,
    input line_addr_t [VB_ENTRIES-1:0] i_vb_addr,
    input logic i_maint_valid,
    input slc_maint_t i_maint,
    output logic o_maint_ready,
    input logic i_contain_valid,
    input line_addr_t i_contain_addr,
    output logic o_contain_ready,

    // Passes in S2 to S6, and what S5 and S6 do this cycle
    input logic i_s2_valid,
    input stage_t i_s2,
    input logic i_s3_valid,
    input stage_t i_s3,
    input logic i_s4_valid,
    input stage_t i_s4,
    input logic i_s5_valid,
    input stage_t i_s5,
    input logic i_s6_valid,
    input logic i_s6_arrays,
    input line_addr_t i_s6_addr,
    input logic i_sf_wr_valid,
    input logic i_slc_wr_valid,
    input logic i_s5_mem_wr,
    input logic [SNPQ_COUNT_W-1:0] i_snpq_count,
    input logic [4:0] i_memwr_free,
    input logic [DQ_COUNT_W-1:0] i_dq_count,

    // Pass taken
    output logic   o_go,
    output stage_t o_s1,
    output logic   o_victim_wr_claim
);

  localparam int STAGES = 5;

  logic [STAGES-1:0] stage_live;
  logic [STAGES-1:0][SLC_SET_W-1:0] stage_slc_set;
  logic [STAGES-1:0][SF_SET_W-1:0] stage_sf_set;
  logic pres_held;
  logic preq_held;
  logic vpass_held;
  logic [VB_ENTRIES-1:0] entry_held;
  logic maint_held;
  logic maint_line_held;
  logic maint_set_held;
  line_addr_t maint_addr;
  logic pres_go;
  logic vpass_go;
  logic maint_go;
  logic contain_held;
  logic contain_go;
  logic preq_go;
  logic snpq_block;
  logic vpass_mem_ok;
  logic [2:0] trk_in_flight;
  logic [2:0] wr_ahead;
  logic [2:0] arrays_ahead;
  logic vpass_cmd_ok;
  logic vpass_ptl;
  logic maint_alone;
  logic contain_alone;
  logic vpass_block;

  // Sets of the passes in S2 to S6 that read the arrays
  always_comb begin
    stage_live = {
      i_s6_valid && i_s6_arrays,
      i_s5_valid && i_s5.arrays,
      i_s4_valid && i_s4.arrays,
      i_s3_valid && i_s3.arrays,
      i_s2_valid && i_s2.arrays
    };
    stage_sf_set = {
      i_s6_addr[SF_SET_W-1:0],
      i_s5.pass.addr[SF_SET_W-1:0],
      i_s4.pass.addr[SF_SET_W-1:0],
      i_s3.pass.addr[SF_SET_W-1:0],
      i_s2.pass.addr[SF_SET_W-1:0]
    };
    stage_slc_set = {
      i_s6_addr[SLC_SET_W-1:0],
      i_s5.pass.addr[SLC_SET_W-1:0],
      i_s4.pass.addr[SLC_SET_W-1:0],
      i_s3.pass.addr[SLC_SET_W-1:0],
      i_s2.pass.addr[SLC_SET_W-1:0]
    };
  end

  // Hold a pass whose set is still on its way through S2 to S6, or whose bank S6 writes.
  // Both sets are the low bits of one line address, so a match of the wider set implies
  // a match of the narrower, and only the narrower is compared.
  localparam int HOLD_SET_W = (SLC_SET_W < SF_SET_W) ? SLC_SET_W : SF_SET_W;

  function automatic logic held(input logic [SLC_SET_W-1:0] set, input logic [STAGES-1:0] live,
                                input logic [STAGES-1:0][SLC_SET_W-1:0] sets, input logic sf_wr,
                                input logic slc_wr, input logic [1:0] wr_bank);
    logic hold;
    hold = 1'b0;
    for (int st = 0; st < STAGES; st++) begin
      if (live[st] && (sets[st][HOLD_SET_W-1:0] == set[HOLD_SET_W-1:0])) hold = 1'b1;
    end
    if ((sf_wr || slc_wr) && wr_bank == set[1:0]) hold = 1'b1;
    return hold;
  endfunction

  assign pres_held = held(
      i_pres.addr[SLC_SET_W-1:0],
      stage_live,
      stage_slc_set,
      i_sf_wr_valid,
      i_slc_wr_valid,
      i_s6_addr[1:0]
  );
  assign preq_held = held(
      i_preq.addr[SLC_SET_W-1:0],
      stage_live,
      stage_slc_set,
      i_sf_wr_valid,
      i_slc_wr_valid,
      i_s6_addr[1:0]
  );

  // Check every victim entry's line from the victim buffer's registers and pick the
  // one the victim pass names, since the pass's own address comes late out of the
  // buffer's pick
  always_comb begin
    for (int v = 0; v < VB_ENTRIES; v++) begin
      entry_held[v] = held(
          i_vb_addr[v][SLC_SET_W-1:0],
          stage_live,
          stage_slc_set,
          i_sf_wr_valid,
          i_slc_wr_valid,
          i_s6_addr[1:0]
      );
    end
  end

  assign vpass_held = entry_held[i_vpass.vb];

  // A scrub step names a set and a way but no line
  assign maint_addr = (i_maint.kind inside {MAINT_POISON, MAINT_POISON_SET}) ?
      i_maint.addr : line_addr_t'(i_maint.set[SLC_SET_W-1:0]);

  // Check both addresses a maintenance request may name and pick by its kind, which
  // keeps the pick off the compare
  assign maint_line_held = held(
      i_maint.addr[SLC_SET_W-1:0],
      stage_live,
      stage_slc_set,
      i_sf_wr_valid,
      i_slc_wr_valid,
      i_s6_addr[1:0]
  );
  assign maint_set_held = held(
      i_maint.set[SLC_SET_W-1:0],
      stage_live,
      stage_slc_set,
      i_sf_wr_valid,
      i_slc_wr_valid,
      i_s6_addr[1:0]
  );
  assign maint_held = (i_maint.kind inside {MAINT_POISON, MAINT_POISON_SET}) ? maint_line_held :
      maint_set_held;

  assign contain_held = held(
      i_contain_addr[SLC_SET_W-1:0],
      stage_live,
      stage_slc_set,
      i_sf_wr_valid,
      i_slc_wr_valid,
      i_s6_addr[1:0]
  );

  // Keep room in the snoop queue for every tracker pass already past S1, so S5 never stalls
  assign trk_in_flight = 3'(i_s2_valid && i_s2.trk) + 3'(i_s3_valid && i_s3.trk) +
                         3'(i_s4_valid && i_s4.trk) + 3'(i_s5_valid && i_s5.trk);
  assign snpq_block = ({1'b0, i_snpq_count} + 5'(trk_in_flight)) >= 5'(SNPQ_DEPTH);

  // Admit a victim pass only when a write slot is left after every write that a pass
  // ahead of it may still make, because a victim pass cannot replay. Requests and
  // replays take no write slot while a victim pass waits or is on its way to S5, so
  // only the result and victim passes ahead count.
  assign wr_ahead = 3'(i_s2_valid && i_s2.may_write) + 3'(i_s3_valid && i_s3.may_write) +
                    3'(i_s4_valid && i_s4.may_write) + 3'(i_s5_mem_wr);
  assign vpass_mem_ok = (5'(wr_ahead) < i_memwr_free);
  assign o_victim_wr_claim = i_vpass_valid || (i_s2_valid && !i_s2.trk && !i_s2.maint) ||
      (i_s3_valid && !i_s3.trk && !i_s3.maint);

  // Admit a victim pass with partial data only when the SLC command queue keeps room
  // for its WRITE after the two commands that each pass ahead may queue, because on a
  // hit the data must merge into the SLC line. Requests and containment passes wait
  // meanwhile, so the pipe drains ahead of it. Maintenance still goes, because the SLC
  // holds its command queue until its poison update has been taken.
  assign vpass_ptl = i_vpass_valid && i_vpass.data_ptl;
  assign arrays_ahead = 3'(i_s2_valid && i_s2.arrays) + 3'(i_s3_valid && i_s3.arrays) +
                        3'(i_s4_valid && i_s4.arrays) + 3'(i_s5_valid && i_s5.arrays);
  assign vpass_cmd_ok = !i_vpass.data_ptl ||
      ((DQ_COUNT_W + 2)'(i_dq_count) + (DQ_COUNT_W + 2)'({arrays_ahead, 1'b0}) <
       (DQ_COUNT_W + 2)'(DQ_DEPTH));

  // Arbitrate: result, then victim, then maintenance, then containment, then replay or
  // request
  assign pres_go = i_init_done && i_pres_valid && !pres_held && !snpq_block;
  assign vpass_go = i_init_done && i_vpass_valid && !vpass_held && vpass_mem_ok && vpass_cmd_ok &&
      !pres_go;
  assign maint_go = i_init_done && i_maint_valid && !maint_held && !pres_go && !vpass_go;
  assign contain_go = i_init_done && i_contain_valid && !contain_held && !pres_go && !vpass_go &&
      !maint_go && !vpass_ptl;

  // Let a request through only where no victim pass goes or waits with partial data.
  // The victim pass's terms come last, because they leave the victim buffer late, so
  // maintenance and containment are taken as they go when no victim pass does.
  assign maint_alone = i_init_done && i_maint_valid && !maint_held && !pres_go;
  assign contain_alone = i_init_done && i_contain_valid && !contain_held && !pres_go &&
      !maint_alone;
  assign vpass_block = i_vpass_valid && (i_vpass.data_ptl ||
                                         (!vpass_held && vpass_mem_ok && !pres_go));
  assign preq_go = i_init_done && i_preq_valid && !preq_held && !snpq_block && !pres_go &&
                   !maint_alone && !contain_alone && !vpass_block;
  assign o_go = pres_go || vpass_go || maint_go || contain_go || preq_go;

  assign o_pres_ready = pres_go;
  assign o_vpass_ready = vpass_go;
  assign o_maint_ready = maint_go;
  assign o_contain_ready = contain_go;
  assign o_preq_ready = preq_go;

  always_comb begin
    o_s1 = '0;
    if (pres_go) begin
      o_s1.trk = 1'b1;
      o_s1.arrays = 1'b1;
      o_s1.pass = i_pres;
      o_s1.may_write = 1'b1;
      o_s1.stash_write = is_stash_write(i_pres.opcode);
      o_s1.stash_once = is_stash_once(i_pres.opcode);
    end else if (vpass_go) begin
      o_s1.arrays = 1'b1;
      o_s1.may_write = 1'b1;
      o_s1.pass.kind = PASS_VICTIM;
      o_s1.pass.addr = i_vpass.addr;
      o_s1.pass.has_line = 1'b1;
      o_s1.pass.line = i_vpass.line;
      o_s1.pass.rn = rn_idx_t'(i_vpass.owner);
      o_s1.pass.snp.data_ptl = i_vpass.data_ptl;
      o_s1.vb = i_vpass.vb;
    end else if (maint_go) begin
      o_s1.arrays = 1'b1;
      o_s1.maint = 1'b1;
      o_s1.m = i_maint;
      o_s1.pass.kind = PASS_MAINT;
      o_s1.pass.addr = maint_addr;
    end else if (contain_go) begin
      o_s1.arrays = 1'b1;
      o_s1.maint = 1'b1;
      o_s1.m.kind = MAINT_CONTAIN;
      o_s1.m.set = SLC_SET_W_MAX'(i_contain_addr[SLC_SET_W-1:0]);
      o_s1.m.addr = i_contain_addr;
      o_s1.pass.kind = PASS_MAINT;
      o_s1.pass.addr = i_contain_addr;
    end else begin
      o_s1.trk = 1'b1;
      o_s1.arrays = 1'b1;
      o_s1.pass = i_preq;
      o_s1.stash_write = is_stash_write(i_preq.opcode);
      o_s1.stash_once = is_stash_once(i_preq.opcode);
    end
  end

  // Fields that later stages use, and the SF sets ahead, which only performance probes read
  logic unused_fields;
  assign unused_fields = ^{i_vpass, i_s2, i_s3, i_s4, i_s5, i_s6_addr, stage_sf_set};

  // Assertions

`ifndef SYNTHESIS
  a_pres_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pres_valid && !o_pres_ready |=> i_pres_valid && $stable(
      i_pres
  ))
  else $error("result pass dropped or changed before it was taken");

  a_preq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_preq_valid && !o_preq_ready |=> i_preq_valid && $stable(
      i_preq
  ))
  else $error("request pass dropped or changed before it was taken");

  a_vpass_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_vpass_valid && !o_vpass_ready |=> i_vpass_valid && $stable(
      i_vpass
  ))
  else $error("victim pass dropped or changed before it was taken");

  a_maint_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_maint_valid && !o_maint_ready |=> i_maint_valid && $stable(
      i_maint
  ))
  else $error("maintenance request dropped or changed before it was taken");

  a_no_pass_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_go)
  else $error("pass taken during the initialization walk");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_pres_ready, o_preq_ready, o_vpass_ready, o_maint_ready, o_contain_ready}
  ))
  else $error("more than one pass taken in a cycle");

  a_request_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   preq_go == (i_init_done && i_preq_valid && !preq_held && !snpq_block && !pres_go &&
                               !vpass_go && !maint_go && !vpass_ptl && !contain_go))
  else $error("request grant differs from the arbitration order");

  a_vpass_entry_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_vpass_valid |-> i_vpass.addr == i_vb_addr[i_vpass.vb])
  else $error("victim pass address differs from its victim entry");

  a_victim_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_vpass_ready |-> i_memwr_free > 5'(i_s5_mem_wr))
  else $error("victim pass taken with no write slot left for it");
`endif

endmodule
