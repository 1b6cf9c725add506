// Synchronous FIFO

module ehn_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_push_valid,
    output logic                         o_push_ready,
    input  logic [            WIDTH-1:0] i_push_data,
    output logic                         o_pop_valid,
    input  logic                         i_pop_ready,
    output logic [            WIDTH-1:0] o_pop_data,
    output logic [$clog2(DEPTH + 1)-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] storage_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  // Handshakes
  assign o_push_ready = (count_r != FULL);
  assign o_pop_valid = (count_r != '0);
  assign push = i_push_valid && o_push_ready;
  assign pop = i_pop_ready && o_pop_valid;

  // Advance pointers, wrapping at DEPTH
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Write storage, which is not reset
  always_ff @(posedge i_clk) begin
    if (push) begin
      storage_r[wr_ptr_r] <= i_push_data;
    end
  end

  // Read port as an AND-OR mux, so no pointer value reads past the storage
  always_comb begin
    o_pop_data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      o_pop_data = o_pop_data | ({WIDTH{rd_ptr_r == PTR_W'(i)}} & storage_r[i]);
    end
  end

  assign o_count = count_r;

  // Assertions
  if (DEPTH < 1) begin : g_bad_depth
    $error("DEPTH must be at least 1");
  end

  a_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> o_push_ready)
  else $error("push into a full FIFO");

  a_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_ready |-> o_pop_valid)
  else $error("pop from an empty FIFO");

  // Range checks only where the width leaves spare codes
  if (2 ** COUNT_W != DEPTH + 1) begin : g_count_range
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL);
  end

  if (2 ** PTR_W != DEPTH) begin : g_ptr_range
    a_ptr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r <= LAST && rd_ptr_r <= LAST);
  end

  a_ptr_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (count_r == '0 || count_r == FULL) == (wr_ptr_r == rd_ptr_r));

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_push_valid | i_pop_ready));

endmodule
