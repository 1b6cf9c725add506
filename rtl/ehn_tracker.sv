// Transaction tracker

module ehn_tracker
  import ehn_pkg::*;
  import ehn_tracker_pkg::*;
#(
    parameter  int SLC_SETS  = SLC_SETS_FULL,
    parameter  int SF_SETS   = SF_SETS_FULL,
    localparam int SLC_SET_W = $clog2(SLC_SETS),
    localparam int SF_SET_W  = $clog2(SF_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input node_id_t i_node_id,
    input logic i_alloc_valid,
    input trk_alloc_t i_alloc,
    output logic o_retire_valid,
    output qos_class_t o_retire_class,
    input logic i_irsp_valid,
    input ingress_rsp_t i_irsp,
    output logic o_irsp_ready,
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input line_addr_t [VB_ENTRIES-1:0] i_vb_addr,
    input logic [VB_ENTRIES-1:0] i_vb_freed,
    output logic o_pres_valid,
    output pass_req_t o_pres,
    input logic i_pres_ready,
    output logic o_preq_valid,
    output pass_req_t o_preq,
    input logic i_preq_ready,
    input logic i_out_valid,
    input pass_out_t i_out,
    input logic [SF_SET_W-1:0] i_lock_sf_set,
    output way_mask_t o_lock_sf_mask,
    input logic [SLC_SET_W-1:0] i_lock_slc_set,
    output way_mask_t o_lock_slc_mask,
    output logic [3:0] o_resv,
    input logic i_db_freed,
    input logic i_memrd_freed,
    input logic i_memwr_freed,
    input logic i_snp_cmd_valid,
    input owner_t i_snp_cmd_owner,
    input logic i_snp_done_valid,
    input snp_done_t i_snp_done,
    input logic i_rsp_valid,
    input rsp_flit_t i_rsp,
    input logic i_dat_evt_valid,
    input db_evt_t i_dat_evt,
    input logic i_mem_done_valid,
    input trk_id_t i_mem_done_trk,
    input logic i_slc_done_valid,
    input slc_ddone_t i_slc_done,
    input logic i_monitor_valid,
    input monitor_rsp_t i_monitor,
    input logic i_alu_done_valid,
    input alu_done_t i_alu_done,
    output logic o_txrsp_valid,
    output rsp_flit_t o_txrsp,
    input logic i_txrsp_ready,
    output logic o_send_valid,
    output db_send_t o_send,
    input logic i_send_ready,
    input logic i_send_done_valid,
    input owner_t i_send_done_tag,
    output logic o_free_valid,
    output db_line_t o_free_line,
    output logic o_close_valid,
    output owner_t o_close_owner,
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic o_proto_err_valid,
    output err_rpt_t o_proto_err,
    input logic i_absorb_clear,
    output logic [TRK_ENTRIES-1:0] o_absorbing,
    output logic o_contain_valid,
    output line_addr_t o_contain_addr,
    input logic i_contain_ready,
    output logic o_idle
);

  localparam int N = TRK_ENTRIES;
  localparam int ARB_GROUPS = 8;

  // Entry status
  entry_vec_t live;
  entry_vec_t tail;
  entry_vec_t has_next;
  entry_vec_t req_ready;
  entry_vec_t replay_ready;
  entry_vec_t result_ready;
  entry_vec_t rsp_want;
  entry_vec_t send_want;
  entry_vec_t send_armed;
  entry_vec_t retire_ready;
  entry_vec_t has_line;
  entry_vec_t sf_lock;
  entry_vec_t slc_lock;
  entry_vec_t wdog_fire;
  entry_vec_t ack_stray;
  entry_vec_t keep;
  entry_vec_t chain_err;
  entry_vec_t absorbing;
  entry_vec_t close_want;
  entry_vec_t held;
  entry_vec_t drop_want;
  db_line_t drop_lines[N];
  entry_vec_t busy;
  entry_vec_t contain_want;
  entry_vec_t contain_taken;
  logic [3:0] drop_turn[N];
  trk_id_t next_id[N];
  line_addr_t line_addr[N];
  logic [3:0] res_wait[N];
  logic [3:0] resv[N];
  logic [3:0] lacked[N];
  pass_req_t pass[N];
  rsp_flit_t rsp[N];
  db_send_t send[N];
  qos_class_t cls[N];
  db_line_t line[N];
  way_t sf_way[N];
  way_t slc_way[N];
  err_rpt_t wdog_err[N];

  // Entry controls
  entry_vec_t alloc_en;
  entry_vec_t set_next;
  entry_vec_t wake;
  entry_vec_t offer_load;
  entry_vec_t accept;
  entry_vec_t out_en;
  entry_vec_t snp_cmd_en;
  entry_vec_t snp_en;
  entry_vec_t mem_en;
  entry_vec_t wdata_en;
  entry_vec_t wbeat_en;
  entry_vec_t ack_en;
  entry_vec_t slc_en;
  entry_vec_t mon_en;
  entry_vec_t alu_en;
  entry_vec_t rsp_load;
  entry_vec_t rsp_done;
  entry_vec_t send_load;
  entry_vec_t send_done;
  entry_vec_t retire_sel;
  entry_vec_t wdog_taken;
  logic [3:0] res_wake[N];

  // Age order: elder[i][j] is set when entry j was allocated before entry i
  entry_vec_t elder[N];

  // Allocate the lowest free entry
  entry_vec_t free_pick;
  trk_id_t alloc_id;

  assign free_pick = first_set(~live);
  assign alloc_id  = encode(free_pick);
  assign alloc_en  = i_alloc_valid ? free_pick : '0;

  // Compare the new line and link the new entry
  trk_id_t new_id;
  pass_req_t fresh;
  logic new_link;
  logic new_line_err;
  logic new_vb_wait;
  vb_id_t new_vb_idx;
  logic new_go;

  ehn_tracker_link u_link (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc      (i_alloc),
      .i_alloc_id   (alloc_id),
      .i_line_addr  (line_addr),
      .i_tail       (tail),
      .i_absorbing  (absorbing),
      .i_held       (held),
      .i_retire_sel (retire_sel),
      .i_keep       (keep),
      .i_vb_valid   (i_vb_valid),
      .i_vb_addr    (i_vb_addr),
      .i_vb_freed   (i_vb_freed),
      .o_new_id     (new_id),
      .o_fresh      (fresh),
      .o_set_next   (set_next),
      .o_link       (new_link),
      .o_line_err   (new_line_err),
      .o_vb_wait    (new_vb_wait),
      .o_vb_idx     (new_vb_idx),
      .o_go         (new_go)
  );

  // Request and result passes
  entry_vec_t replay_pick;

  assign replay_pick = oldest(replay_ready, elder);

  ehn_tracker_issue #(
      .N         (N),
      .ARB_GROUPS(ARB_GROUPS)
  ) u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_new_go      (new_go),
      .i_new_id      (new_id),
      .i_fresh       (fresh),
      .i_req_ready   (req_ready),
      .i_replay_ready(replay_ready),
      .i_replay_pick (replay_pick),
      .i_result_ready(result_ready),
      .i_pass        (pass),
      .o_offer_load  (offer_load),
      .o_accept      (accept),
      .o_preq_valid  (o_preq_valid),
      .o_preq        (o_preq),
      .i_preq_ready  (i_preq_ready),
      .o_pres_valid  (o_pres_valid),
      .o_pres        (o_pres),
      .i_pres_ready  (i_pres_ready)
  );

  // Route outcomes and events to their entries
  logic ack_in;
  logic dat_last;
  logic dat_write;
  logic slc_in;

  assign ack_in   = i_rsp_valid && i_rsp.opcode == RSP_COMP_ACK && i_rsp.txn_id < txn_id_t'(N);
  assign dat_last = i_dat_evt_valid && i_dat_evt.last && i_dat_evt.owner < owner_t'(N);
  assign slc_in   = i_slc_done_valid && i_slc_done.trk_valid;
  assign dat_write = i_dat_evt_valid && i_dat_evt.owner < owner_t'(N) &&
      (i_dat_evt.opcode == DAT_COPY_BACK_WR_DATA || i_dat_evt.opcode == DAT_NON_COPY_BACK_WR_DATA);

  always_comb begin
    out_en     = '0;
    snp_cmd_en = '0;
    snp_en     = '0;
    mem_en     = '0;
    wdata_en   = '0;
    wbeat_en   = '0;
    ack_en     = '0;
    slc_en     = '0;
    mon_en     = '0;
    alu_en     = '0;
    if (i_out_valid) begin
      out_en[i_out.trk] = 1'b1;
    end
    if (i_snp_cmd_valid && i_snp_cmd_owner < owner_t'(N)) begin
      snp_cmd_en[trk_id_t'(i_snp_cmd_owner)] = 1'b1;
    end
    if (i_snp_done_valid && i_snp_done.owner < owner_t'(N)) begin
      snp_en[trk_id_t'(i_snp_done.owner)] = 1'b1;
    end
    if (dat_last && i_dat_evt.opcode == DAT_COMP_DATA) begin
      mem_en[trk_id_t'(i_dat_evt.owner)] = 1'b1;
    end
    if (i_mem_done_valid) begin
      mem_en[i_mem_done_trk] = 1'b1;
    end
    if (dat_last && (i_dat_evt.opcode == DAT_COPY_BACK_WR_DATA ||
                     i_dat_evt.opcode == DAT_NON_COPY_BACK_WR_DATA)) begin
      wdata_en[trk_id_t'(i_dat_evt.owner)] = 1'b1;
    end
    if (dat_write) begin
      wbeat_en[trk_id_t'(i_dat_evt.owner)] = 1'b1;
    end
    if (ack_in) begin
      ack_en[trk_id_t'(i_rsp.txn_id)] = 1'b1;
    end
    if (slc_in) begin
      slc_en[i_slc_done.trk] = 1'b1;
    end
    if (i_monitor_valid && i_monitor.op == MONITOR_EXCL_STORE) begin
      mon_en[i_monitor.trk] = 1'b1;
    end
    if (i_alu_done_valid) begin
      alu_en[i_alu_done.trk] = 1'b1;
    end
  end

  // Wake replay waiters one at a time, oldest first. Each resource has a turn. A
  // free gives one, and a replay that held the turn hands it on unless it lacked the
  // resource again, because two frees can arrive as one pulse. A turn that finds no
  // waiter is kept until one comes: a pass refused by the reserve may still be in
  // the pipe when the turn that drops the reserve goes by, and no free may follow.
  // A replay that lacked the resource again had it taken by others, whose frees
  // give the next turn.
  logic [3:0] freed;
  logic [3:0] lacked_out;
  logic [3:0] turn;
  logic [3:0] turn_up;
  logic [3:0] turn_kept_r;
  logic [3:0] wait_now[N];
  entry_vec_t waiters[4];
  entry_vec_t wake_pick[4];

  assign freed = {i_memwr_freed, i_memrd_freed, i_db_freed, |i_vb_freed};
  assign lacked_out = lacked[i_out.trk];

  // Give the turns of an entry absorbed while waiting a cycle later, once it has
  // left the waiters, because it may take a turn in the cycle it is absorbed
  logic [3:0] dropped;
  logic [3:0] dropped_r;

  always_comb begin
    dropped = '0;
    for (int i = 0; i < N; i++) begin
      dropped = dropped | drop_turn[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= '0;
    end else begin
      dropped_r <= dropped;
    end
  end

  // An entry waits for one resource at a time and keeps each turn it takes
  always_comb begin
    for (int i = 0; i < N; i++) begin
      wait_now[i] = wait_first(res_wait[i]);
    end
    for (int r = 0; r < 4; r++) begin
      turn[r] = freed[r] || dropped_r[r] ||
          (i_out_valid && lacked_out[r] && !i_out.vb_wait && !(i_out.replay && i_out.lack[r]));
      turn_up[r] = turn[r] || turn_kept_r[r];
      for (int i = 0; i < N; i++) begin
        waiters[r][i] = wait_now[i][r];
      end
      wake_pick[r] = turn_up[r] ? oldest(waiters[r], elder) : '0;
    end
    for (int i = 0; i < N; i++) begin
      for (int r = 0; r < 4; r++) begin
        res_wake[i][r] = wake_pick[r][i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_kept_r <= '0;
    end else begin
      for (int r = 0; r < 4; r++) begin
        turn_kept_r[r] <= turn_up[r] && (waiters[r] == '0);
      end
    end
  end

  // Reserve each resource while a replay waits for it or carries it
  always_comb begin
    o_resv = '0;
    for (int i = 0; i < N; i++) begin
      o_resv = o_resv | resv[i];
    end
  end

  // Responses and data sends
  logic txrsp_valid;

  ehn_tracker_tx #(
      .N         (N),
      .ARB_GROUPS(ARB_GROUPS)
  ) u_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_node_id        (i_node_id),
      .i_irsp_valid     (i_irsp_valid),
      .i_irsp           (i_irsp),
      .o_irsp_ready     (o_irsp_ready),
      .i_rsp_want       (rsp_want),
      .i_rsp            (rsp),
      .o_rsp_load       (rsp_load),
      .o_rsp_done       (rsp_done),
      .o_txrsp_valid    (txrsp_valid),
      .o_txrsp          (o_txrsp),
      .i_txrsp_ready    (i_txrsp_ready),
      .i_slc_in         (slc_in),
      .i_slc_trk        (i_slc_done.trk),
      .i_slc_en         (slc_en),
      .i_send_want      (send_want),
      .i_send_armed     (send_armed),
      .i_send           (send),
      .o_send_load      (send_load),
      .o_send_done      (send_done),
      .o_send_valid     (o_send_valid),
      .o_send           (o_send),
      .i_send_ready     (i_send_ready),
      .i_send_done_valid(i_send_done_valid),
      .i_send_done_tag  (i_send_done_tag)
  );

  assign o_txrsp_valid = txrsp_valid;

  // Retire entries, wake their chains and free their lines
  logic retired;
  logic retire_valid;
  logic free_valid;
  logic close_valid;
  entry_vec_t wake_err;
  entry_vec_t line_drop;
  entry_vec_t close_pick;

  ehn_tracker_retire u_retire (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_elder       (elder),
      .i_live        (live),
      .i_retire_ready(retire_ready),
      .i_keep        (keep),
      .i_has_next    (has_next),
      .i_next_id     (next_id),
      .i_chain_err   (chain_err),
      .i_has_line    (has_line),
      .i_line        (line),
      .i_class       (cls),
      .i_drop_want   (drop_want),
      .i_drop_lines  (drop_lines),
      .i_close_want  (close_want),
      .o_retire_sel  (retire_sel),
      .o_wake        (wake),
      .o_wake_err    (wake_err),
      .o_line_drop   (line_drop),
      .o_close_pick  (close_pick),
      .o_retired     (retired),
      .o_retire_valid(retire_valid),
      .o_retire_class(o_retire_class),
      .o_free_valid  (free_valid),
      .o_free_line   (o_free_line),
      .o_close_valid (close_valid),
      .o_close_owner (o_close_owner)
  );

  assign o_retire_valid = retire_valid;
  assign o_free_valid   = free_valid;
  assign o_close_valid  = close_valid;

  // Way locks of the set under lookup
  always_comb begin
    o_lock_sf_mask  = '0;
    o_lock_slc_mask = '0;
    for (int i = 0; i < N; i++) begin
      if (sf_lock[i] && line_addr[i][SF_SET_W-1:0] == i_lock_sf_set) begin
        o_lock_sf_mask[sf_way[i]] = 1'b1;
      end
      if (slc_lock[i] && line_addr[i][SLC_SET_W-1:0] == i_lock_slc_set) begin
        o_lock_slc_mask[slc_way[i]] = 1'b1;
      end
    end
  end

  // Report watchdog expiries and stray CompAcks
  logic tick;
  logic proto_valid;

  ehn_tracker_report u_report (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wdog_fire      (wdog_fire),
      .i_wdog_err       (wdog_err),
      .o_tick           (tick),
      .o_wdog_taken     (wdog_taken),
      .o_err_valid      (o_err_valid),
      .o_err            (o_err),
      .i_rsp_valid      (i_rsp_valid),
      .i_rsp            (i_rsp),
      .i_ack_in         (ack_in),
      .i_ack_stray      (ack_stray),
      .o_proto_err_valid(proto_valid),
      .o_proto_err      (o_proto_err)
  );

  assign o_proto_err_valid = proto_valid;

  // Idle once no entry is busy and no retirement or response is still on its way
  // out. Absorbing entries with nothing left to send count as idle.
  assign o_absorbing = absorbing;

  assign o_idle = (busy == '0) && !retired && !retire_valid && !free_valid && !txrsp_valid &&
      !proto_valid && !close_valid;

  // Offer one containment pass at a time from a register. The offered entry keeps
  // its request until the pass is taken, so it is left out of the next pick.
  entry_vec_t contain_offered;
  entry_vec_t contain_pick;
  logic contain_valid_r;
  trk_id_t contain_id_r;
  line_addr_t contain_addr_r;
  line_addr_t contain_pick_addr;

  assign contain_offered = contain_valid_r ? (entry_vec_t'(1) << contain_id_r) : '0;
  assign contain_taken = i_contain_ready ? contain_offered : '0;
  assign contain_pick = first_set(contain_want & ~contain_offered);

  always_comb begin
    contain_pick_addr = '0;
    for (int i = 0; i < N; i++) begin
      contain_pick_addr = contain_pick_addr | (line_addr[i] & {LINE_ADDR_W{contain_pick[i]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      contain_valid_r <= 1'b0;
    end else if (!contain_valid_r || i_contain_ready) begin
      contain_valid_r <= (contain_pick != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!contain_valid_r || i_contain_ready) begin
      contain_id_r   <= encode(contain_pick);
      contain_addr_r <= contain_pick_addr;
    end
  end

  assign o_contain_valid = contain_valid_r;
  assign o_contain_addr  = contain_addr_r;

  // Keep the age order of entries
  for (genvar gi = 0; gi < N; gi++) begin : g_age_row
    for (genvar gj = 0; gj < N; gj++) begin : g_age_col
      if (gi < gj) begin : g_pair
        logic older_r;
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            older_r <= 1'b0;
          end else if (alloc_en[gi]) begin
            older_r <= 1'b0;
          end else if (alloc_en[gj]) begin
            older_r <= 1'b1;
          end
        end
        assign elder[gj][gi] = older_r;
        assign elder[gi][gj] = !older_r;
      end else if (gi == gj) begin : g_self
        assign elder[gi][gi] = 1'b0;
      end
    end
  end

  // Entries
  for (genvar gi = 0; gi < N; gi++) begin : g_entry
    ehn_tracker_entry #(
        .ID(gi)
    ) u_entry (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_alloc        (alloc_en[gi]),
        .i_alloc_req    (i_alloc),
        .i_link         (new_link),
        .i_line_err     (new_line_err),
        .i_vb_hit       (new_vb_wait),
        .i_vb_hit_idx   (new_vb_idx),
        .i_set_next     (set_next[gi]),
        .i_next_id      (new_id),
        .i_wake         (wake[gi]),
        .i_wake_err     (wake_err[gi]),
        .i_offer_load   (offer_load[gi]),
        .i_accept       (accept[gi]),
        .i_out_en       (out_en[gi]),
        .i_out          (i_out),
        .i_snp_cmd_en   (snp_cmd_en[gi]),
        .i_snp_en       (snp_en[gi]),
        .i_snp_res      (i_snp_done.result),
        .i_mem_en       (mem_en[gi]),
        .i_wdata_en     (wdata_en[gi]),
        .i_wbeat_en     (wbeat_en[gi]),
        .i_wdata_res    ({i_dat_evt.resp, i_dat_evt.resp_err}),
        .i_ack_en       (ack_en[gi]),
        .i_ack_src      (i_rsp.src_id),
        .i_slc_en       (slc_en[gi]),
        .i_mon_en       (mon_en[gi]),
        .i_mon_exok     (i_monitor.exok),
        .i_alu_en       (alu_en[gi]),
        .i_alu_derr     (i_alu_done.derr),
        .i_alu_malformed(i_alu_done.malformed),
        .i_res_wake     (res_wake[gi]),
        .i_vb_valid     (i_vb_valid),
        .i_vb_freed     (i_vb_freed),
        .i_rsp_load     (rsp_load[gi]),
        .i_rsp_done     (rsp_done[gi]),
        .i_send_load    (send_load[gi]),
        .i_send_done    (send_done[gi]),
        .i_retire       (retire_sel[gi]),
        .i_close_taken  (close_pick[gi]),
        .i_line_drop    (line_drop[gi]),
        .i_tick         (tick),
        .i_wdog_limit   (i_cfg.wdog_limit),
        .i_wdog_taken   (wdog_taken[gi]),
        .i_absorb_clear (i_absorb_clear),
        .i_contain_taken(contain_taken[gi]),
        .o_live         (live[gi]),
        .o_tail         (tail[gi]),
        .o_has_next     (has_next[gi]),
        .o_next         (next_id[gi]),
        .o_line_addr    (line_addr[gi]),
        .o_req_ready    (req_ready[gi]),
        .o_replay_ready (replay_ready[gi]),
        .o_result_ready (result_ready[gi]),
        .o_res_wait     (res_wait[gi]),
        .o_resv         (resv[gi]),
        .o_lacked       (lacked[gi]),
        .o_drop_turn    (drop_turn[gi]),
        .o_pass         (pass[gi]),
        .o_rsp_want     (rsp_want[gi]),
        .o_rsp          (rsp[gi]),
        .o_send_want    (send_want[gi]),
        .o_send_armed   (send_armed[gi]),
        .o_send         (send[gi]),
        .o_retire_ready (retire_ready[gi]),
        .o_keep         (keep[gi]),
        .o_chain_err    (chain_err[gi]),
        .o_absorbing    (absorbing[gi]),
        .o_close_want   (close_want[gi]),
        .o_held         (held[gi]),
        .o_drop_want    (drop_want[gi]),
        .o_drop_line    (drop_lines[gi]),
        .o_busy         (busy[gi]),
        .o_class        (cls[gi]),
        .o_has_line     (has_line[gi]),
        .o_line         (line[gi]),
        .o_sf_lock      (sf_lock[gi]),
        .o_sf_way       (sf_way[gi]),
        .o_slc_lock     (slc_lock[gi]),
        .o_slc_way      (slc_way[gi]),
        .o_wdog_fire    (wdog_fire[gi]),
        .o_wdog_err     (wdog_err[gi]),
        .o_contain_want (contain_want[gi]),
        .o_ack_stray    (ack_stray[gi])
    );
  end

  // Inputs this build does not use
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_rsp, i_dat_evt, i_snp_done.owner, i_out.kind, i_slc_done};

  // Assertions
  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> live != '1)
  else $error("allocation with no free entry");

  a_outcome_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid |-> live[i_out.trk]);

  a_contain_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_contain_valid && !i_contain_ready |=> o_contain_valid && $stable(
      o_contain_addr
  ))
  else $error("containment request dropped or changed before it was taken");

  a_wake_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wake));

endmodule
