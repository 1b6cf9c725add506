// Owed-credit queue of one class

module ehn_ingress_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pair pushed this cycle, and the pair held from the cycle before
    input logic i_push,
    input logic [WIDTH-1:0] i_push_data,
    input logic i_held_valid,
    input logic [WIDTH-1:0] i_held,
    output logic o_head_from_push,

    // Head register and the entry that loads into it next
    input logic i_pop,
    output logic o_head_valid,
    output logic [WIDTH-1:0] o_head,
    output logic o_head_load,
    output logic o_next_valid,
    output logic [WIDTH-1:0] o_next
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic head_valid_r;
  logic [WIDTH-1:0] head_r;
  logic head_load;
  logic fifo_push;
  logic fifo_push_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [WIDTH-1:0] fifo_data;
  // verilator lint_off UNUSEDSIGNAL
  logic [COUNT_W-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Load the head from the queue, then the held pair, then a new push
  assign head_load = !head_valid_r || i_pop;
  assign o_head_from_push = head_load && !fifo_valid && !i_held_valid;
  assign fifo_pop = fifo_valid && head_load;
  assign fifo_push = i_held_valid && !(head_load && !fifo_valid);

  ehn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fifo_push),
      .o_push_ready(fifo_push_ready),
      .i_push_data (i_held),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_data),
      .o_count     (fifo_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (head_load) begin
      head_valid_r <= fifo_valid || i_held_valid || i_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      if (fifo_valid) begin
        head_r <= fifo_data;
      end else if (i_held_valid) begin
        head_r <= i_held;
      end else begin
        head_r <= i_push_data;
      end
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head = head_r;
  assign o_head_load = head_load;
  assign o_next_valid = fifo_valid;
  assign o_next = fifo_data;

  // Assertions
  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_push_ready);

endmodule
