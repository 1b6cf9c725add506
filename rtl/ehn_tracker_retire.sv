// Tracker retire and chain wake

module ehn_tracker_retire
  import ehn_pkg::*;
  import ehn_tracker_pkg::*;
#(
    localparam int N = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry status
    input entry_vec_t i_elder[N],
    input entry_vec_t i_live,
    input entry_vec_t i_retire_ready,
    input entry_vec_t i_keep,
    input entry_vec_t i_has_next,
    input trk_id_t i_next_id[N],
    input entry_vec_t i_chain_err,
    input entry_vec_t i_has_line,
    input db_line_t i_line[N],
    input qos_class_t i_class[N],
    input entry_vec_t i_drop_want,
    input db_line_t i_drop_lines[N],
    input entry_vec_t i_close_want,

    // Entry controls
    output entry_vec_t o_retire_sel,
    output entry_vec_t o_wake,
    output entry_vec_t o_wake_err,
    output entry_vec_t o_line_drop,
    output entry_vec_t o_close_pick,

    // Reports
    output logic o_retired,
    output logic o_retire_valid,
    output qos_class_t o_retire_class,
    output logic o_free_valid,
    output db_line_t o_free_line,
    output logic o_close_valid,
    output owner_t o_close_owner
);

  // Retire one entry per cycle
  entry_vec_t retire_pick;
  entry_vec_t retire_sel_r;
  logic retire_any_r;
  trk_id_t retire_id_r;
  logic retired_r;
  trk_id_t retired_id_r;
  logic retired_keep_r;
  logic retire_valid_r;
  qos_class_t retire_class_r;
  logic free_valid_r;
  db_line_t free_line_r;

  // Pick the oldest entry ready to retire and retire it a cycle later, so that no
  // path runs from one entry's state through the pick to another's. A picked entry
  // stays ready until it retires, and it is kept out of the next pick.
  assign retire_pick = oldest(i_retire_ready & ~retire_sel_r, i_elder);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_sel_r <= '0;
      retire_any_r <= 1'b0;
    end else begin
      retire_sel_r <= retire_pick;
      retire_any_r <= (retire_pick != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    retire_id_r <= encode(retire_pick);
  end

  assign o_retire_sel = retire_sel_r;

  // The entry is freed in the cycle it retires. Its chain link, class and line
  // stay in its registers until it is written again, so the wake-up and the
  // reports use them one cycle later. Whether it only releases its chain is read
  // in that cycle too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_r <= 1'b0;
    end else begin
      retired_r <= retire_any_r;
    end
  end

  always_ff @(posedge i_clk) begin
    retired_id_r   <= retire_id_r;
    retired_keep_r <= (retire_sel_r & i_keep) != '0;
  end

  assign o_retired = retired_r;

  // Wake the next entry of the retired entry's line. Behind an absorbed line, and
  // after every release, the next entry completes through the error flow.
  entry_vec_t wake_nxt;
  entry_vec_t wake_err_nxt;
  entry_vec_t wake_err_r;
  entry_vec_t wake_r;

  always_comb begin
    wake_nxt = '0;
    if (retired_r && i_has_next[retired_id_r]) begin
      wake_nxt[i_next_id[retired_id_r]] = 1'b1;
    end
    wake_err_nxt = (retired_keep_r || i_chain_err[retired_id_r]) ? wake_nxt : '0;
  end

  // Register the wake and its error flag per entry to keep the chain lookup off
  // the load enables of every entry. The chained entry wakes one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_r     <= '0;
      wake_err_r <= '0;
    end else begin
      wake_r     <= wake_nxt;
      wake_err_r <= wake_err_nxt;
    end
  end

  assign o_wake = wake_r;
  assign o_wake_err = wake_err_r;

  // Report the retirement and free a line still held. A release that keeps the
  // entry live reports nothing. An absorbing entry frees its line, and an atomic its
  // operand line, through the same port in a cycle that no retirement needs it.
  logic retire_free;
  entry_vec_t drop_pick;
  entry_vec_t line_drop;
  db_line_t drop_line;

  assign retire_free = retired_r && !retired_keep_r && i_has_line[retired_id_r];
  assign drop_pick   = first_set(i_drop_want);
  assign line_drop   = retire_free ? '0 : drop_pick;

  always_comb begin
    drop_line = '0;
    for (int i = 0; i < N; i++) begin
      drop_line = drop_line | (i_drop_lines[i] & {DB_LINE_W{drop_pick[i]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
      free_valid_r   <= 1'b0;
    end else begin
      retire_valid_r <= retired_r && !retired_keep_r;
      free_valid_r   <= retire_free || (drop_pick != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    retire_class_r <= i_class[retired_id_r];
    free_line_r <= retire_free ? i_line[retired_id_r] : drop_line;
  end

  assign o_line_drop = line_drop;
  assign o_retire_valid = retire_valid_r;
  assign o_retire_class = retire_class_r;
  assign o_free_valid = free_valid_r;
  assign o_free_line = free_line_r;

  // Close the snoop gathers of absorbing entries, one per cycle
  entry_vec_t close_pick;
  logic close_valid_r;
  owner_t close_owner_r;

  assign close_pick = first_set(i_close_want);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_valid_r <= 1'b0;
    end else begin
      close_valid_r <= (i_close_want != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    close_owner_r <= owner_t'(encode(close_pick));
  end

  assign o_close_pick  = close_pick;
  assign o_close_valid = close_valid_r;
  assign o_close_owner = close_owner_r;

  // Assertions
  a_release_keeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   retired_r && retired_keep_r |-> i_live[retired_id_r]);

  a_free_with_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> o_retire_valid || $past(
      line_drop != '0
  ));

  a_drop_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(line_drop));

  a_close_absorbing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_close_valid |-> o_close_owner < owner_t'(N));

  a_retire_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(retire_sel_r));

  a_wake_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wake_r));

endmodule
