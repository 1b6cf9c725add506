// FIFO order and count properties

module ehn_fifo_fv #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push_valid,
    input  logic [WIDTH-1:0] i_push_data,
    input  logic             i_pop_ready,
    input  logic             i_mark,
    output logic             o_push_ready,
    output logic             o_pop_valid,
    output logic             o_track_done
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic push_ready;
  logic pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  // The proof reads the RTL on its own, sized by the script, so the
  // instance there takes no parameters
`ifdef FORMAL
  ehn_fifo u_dut (
`else
  ehn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
`endif
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  assign o_push_ready = push_ready;
  assign o_pop_valid  = pop_valid;

  logic push;
  logic pop;

  assign push = i_push_valid && push_ready;
  assign pop  = i_pop_ready && pop_valid;

  // Reference occupancy
  logic [COUNT_W-1:0] model_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Track one marked item and the number of items ahead of it. Any push
  // can be marked, so the proof covers every position in the stream.
  logic track_busy_r;
  logic [COUNT_W-1:0] track_ahead_r;
  logic [WIDTH-1:0] track_data_r;
  logic track_start;
  logic track_out;

  assign track_start = i_mark && push && !track_busy_r;
  assign track_out = track_busy_r && pop && (track_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_busy_r  <= 1'b0;
      track_ahead_r <= '0;
    end else if (track_start) begin
      track_busy_r  <= 1'b1;
      track_ahead_r <= model_count_r - COUNT_W'(pop);
    end else if (track_out) begin
      track_busy_r <= 1'b0;
    end else if (track_busy_r && pop) begin
      track_ahead_r <= track_ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      track_data_r <= i_push_data;
    end
  end

  assign o_track_done = track_out && i_rst_n;

`ifdef FORMAL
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

  // Properties as immediate assertions
  always_comb begin
    if (i_rst_n) begin
      f_count : assert (count == model_count_r);
      f_flags : assert (pop_valid == (model_count_r != '0) && push_ready == (model_count_r != FULL));
      f_track_kept : assert (!track_busy_r || track_ahead_r < model_count_r);
      f_track_order : assert (!track_out || pop_data == track_data_r);
    end
  end
`else
  // Properties
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == model_count_r)
  else $error("count %0d, expected %0d", count, model_count_r);

  a_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pop_valid == (model_count_r != '0) && push_ready == (model_count_r != FULL))
  else $error("flags wrong at occupancy %0d", model_count_r);

  a_track_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_busy_r |-> track_ahead_r < model_count_r)
  else $error("tracked item lost");

  a_track_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_out |-> pop_data == track_data_r)
  else $error("tracked item popped as %h, pushed as %h", pop_data, track_data_r);
`endif

endmodule
