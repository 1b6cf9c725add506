// Near-data atomic ALU

module ehn_atomic_alu
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input alu_req_t i_req,
    output logic o_valid,
    output alu_rsp_t o_rsp
);

  localparam int HALF_W = GRAN_W / 2;

  typedef logic [GRAN_W-1:0] value_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic [DATA_W-1:0] beat_t;
  typedef logic [BE_W-1:0] byte_mask_t;
  typedef logic [GRANS_PER_BEAT-1:0] granule_mask_t;
  typedef logic [4:0] offset_t;
  typedef logic [1:0] width_t;

  typedef enum logic [1:0] {
    KIND_OPERATE = 2'd0,
    KIND_SWAP    = 2'd1,
    KIND_COMPARE = 2'd2
  } kind_e;

  // Fields carried unchanged from the first stage to the last
  typedef struct packed {
    trk_id_t trk;
    logic compare;
    logic malformed;
    offset_t offset;
    byte_mask_t mask;
    beat_t old_data;
    granule_mask_t old_poison;
  } carry_t;

  // Fields that choose the new value and its poison
  typedef struct packed {
    kind_e kind;
    atomic_op_e op;
    logic full_granule;
    logic old_poisoned;
    logic arg_poisoned;
    logic swap_poisoned;
  } control_t;

  // Move the bytes at an offset down to bit 0
  function automatic value_t extract(input beat_t beat, input offset_t offset);
    value_t granule;
    granule = beat[GRAN_W*offset[4:3]+:GRAN_W];
    return granule >> (8 * offset[2:0]);
  endfunction

  // Bytes of an operand, and of an AtomicCompare window of twice that
  function automatic logic [7:0] operand_bytes(input width_t width);
    return 8'((16'd1 << (1 << width)) - 16'd1);
  endfunction

  function automatic logic [15:0] window_bytes(input width_t width);
    return 16'((17'd1 << (2 << width)) - 17'd1);
  endfunction

  function automatic value_t value_bits(input width_t width);
    value_t mask;
    for (int b = 0; b < GRAN_W / 8; b++) begin
      mask[8*b+:8] = {8{operand_bytes(width) [b]}};
    end
    return mask;
  endfunction

  // Decode
  kind_e in_kind;
  logic in_known;
  logic in_size_ok;
  width_t in_width;
  logic in_aligned;
  offset_t in_swap_offset;
  byte_mask_t in_mask;
  byte_mask_t in_window;
  logic in_be_ok;
  logic in_malformed;
  logic in_signed;
  value_t in_value_bits;
  value_t in_old;
  value_t in_arg;
  value_t in_swap;
  logic in_old_sign;
  logic in_arg_sign;
  carry_t in_carry;
  control_t in_control;

  // Operand stage
  logic operand_valid_r;
  carry_t operand_carry_r;
  control_t operand_control_r;
  logic operand_signed_r;
  value_t operand_a_r;
  value_t operand_b_r;
  value_t operand_c_r;
  logic flip_sign;
  value_t half_logic;

  // Half-width stage
  logic half_valid_r;
  carry_t half_carry_r;
  control_t half_control_r;
  value_t half_a_r;
  value_t half_b_r;
  value_t half_c_r;
  logic [HALF_W:0] half_sum_low_r;
  half_t half_sum_high_r;
  half_t half_sum_high_carry_r;
  logic half_less_low_r;
  logic half_equal_low_r;
  logic half_less_high_r;
  logic half_equal_high_r;
  value_t half_logic_r;
  value_t combine_sum;
  logic combine_less;
  logic combine_equal;
  value_t combine_value;
  logic combine_poisoned;
  logic combine_derr;

  // Result stage
  logic result_valid_r;
  carry_t result_carry_r;
  value_t result_value_r;
  logic result_poisoned_r;
  logic result_derr_r;
  logic result_equal_r;
  value_t place_granule;
  granule_mask_t place_target;
  alu_rsp_t place_rsp;

  // Output
  logic out_valid_r;
  alu_rsp_t out_r;

  // Decode the request and check its shape
  always_comb begin
    in_known = 1'b1;
    in_kind  = KIND_OPERATE;
    unique case (i_req.opcode)
      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD: in_kind = KIND_OPERATE;
      REQ_ATOMIC_SWAP: in_kind = KIND_SWAP;
      REQ_ATOMIC_COMPARE: in_kind = KIND_COMPARE;
      default: in_known = 1'b0;
    endcase
  end

  always_comb begin
    if (in_kind == KIND_COMPARE) begin
      in_size_ok = i_req.size >= 3'd1 && i_req.size <= 3'd4;
      in_width   = width_t'(i_req.size - 3'd1);
    end else begin
      in_size_ok = i_req.size <= 3'd3;
      in_width   = width_t'(i_req.size);
    end
  end

  assign in_aligned = (i_req.offset & ((offset_t'(1) << in_width) - offset_t'(1))) == '0;
  assign in_swap_offset = i_req.offset ^ (offset_t'(1) << in_width);
  assign in_mask = byte_mask_t'(operand_bytes(in_width)) << i_req.offset;
  assign in_window = byte_mask_t'(window_bytes(
      in_width
  )) << (i_req.offset & ~((offset_t'(2) << in_width) - offset_t'(1)));
  assign in_be_ok = i_req.be == ((in_kind == KIND_COMPARE) ? in_window : in_mask);
  assign in_malformed = !in_known || !in_size_ok || !in_aligned || !in_be_ok;

  // Extract the operands. Signed max and min extend the sign, every other
  // operation zero-extends.
  assign in_signed = in_kind == KIND_OPERATE && i_req.op inside {ATOMIC_SMAX, ATOMIC_SMIN};
  assign in_value_bits = value_bits(in_width);
  assign in_old = extract(i_req.old_data, i_req.offset);
  assign in_arg = extract(i_req.data, i_req.offset);
  assign in_swap = extract(i_req.data, in_swap_offset);

  always_comb begin
    unique case (in_width)
      2'd0: {in_old_sign, in_arg_sign} = {in_old[7], in_arg[7]};
      2'd1: {in_old_sign, in_arg_sign} = {in_old[15], in_arg[15]};
      2'd2: {in_old_sign, in_arg_sign} = {in_old[31], in_arg[31]};
      default: {in_old_sign, in_arg_sign} = {in_old[63], in_arg[63]};
    endcase
  end

  always_comb begin
    in_carry.trk = i_req.trk;
    in_carry.compare = in_kind == KIND_COMPARE;
    in_carry.malformed = in_malformed;
    in_carry.offset = i_req.offset;
    in_carry.mask = in_malformed ? '0 : in_mask;
    in_carry.old_data = i_req.old_data;
    in_carry.old_poison = i_req.old_poison;
    in_control.kind = in_kind;
    in_control.op = i_req.op;
    in_control.full_granule = in_width == 2'd3;
    in_control.old_poisoned = i_req.old_poison[i_req.offset[4:3]];
    in_control.arg_poisoned = i_req.poison[i_req.offset[4:3]];
    in_control.swap_poisoned = i_req.poison[in_swap_offset[4:3]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_valid_r <= 1'b0;
    end else begin
      operand_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      operand_carry_r <= in_carry;
      operand_control_r <= in_control;
      operand_signed_r <= in_signed;
      operand_a_r <= (in_old & in_value_bits) | ((in_signed && in_old_sign) ? ~in_value_bits : '0);
      operand_b_r <= (in_arg & in_value_bits) | ((in_signed && in_arg_sign) ? ~in_value_bits : '0);
      operand_c_r <= in_swap & in_value_bits;
    end
  end

  // Add and compare each half. The high sum is formed for both carries in,
  // so no stage holds a 64-bit carry chain.
  assign flip_sign = operand_signed_r;

  always_comb begin
    unique case (operand_control_r.op)
      ATOMIC_CLR: half_logic = operand_a_r & ~operand_b_r;
      ATOMIC_SET: half_logic = operand_a_r | operand_b_r;
      default: half_logic = operand_a_r ^ operand_b_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= 1'b0;
    end else begin
      half_valid_r <= operand_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (operand_valid_r) begin
      half_carry_r <= operand_carry_r;
      half_control_r <= operand_control_r;
      half_a_r <= operand_a_r;
      half_b_r <= operand_b_r;
      half_c_r <= operand_c_r;
      half_sum_low_r <= {1'b0, operand_a_r[HALF_W-1:0]} + {1'b0, operand_b_r[HALF_W-1:0]};
      half_sum_high_r <= operand_a_r[GRAN_W-1:HALF_W] + operand_b_r[GRAN_W-1:HALF_W];
      half_sum_high_carry_r <= operand_a_r[GRAN_W-1:HALF_W] + operand_b_r[GRAN_W-1:HALF_W] + half_t'(1);
      half_less_low_r <= operand_a_r[HALF_W-1:0] < operand_b_r[HALF_W-1:0];
      half_equal_low_r <= operand_a_r[HALF_W-1:0] == operand_b_r[HALF_W-1:0];
      half_less_high_r <= {operand_a_r[GRAN_W-1] ^ flip_sign, operand_a_r[GRAN_W-2:HALF_W]} <
                          {operand_b_r[GRAN_W-1] ^ flip_sign, operand_b_r[GRAN_W-2:HALF_W]};
      half_equal_high_r <= operand_a_r[GRAN_W-1:HALF_W] == operand_b_r[GRAN_W-1:HALF_W];
      half_logic_r <= half_logic;
    end
  end

  // Combine the halves and select the new value
  assign combine_sum = {
    half_sum_low_r[HALF_W] ? half_sum_high_carry_r : half_sum_high_r, half_sum_low_r[HALF_W-1:0]
  };
  assign combine_less = half_less_high_r || (half_equal_high_r && half_less_low_r);
  assign combine_equal = half_equal_high_r && half_equal_low_r;

  always_comb begin
    combine_value = half_a_r;
    unique case (half_control_r.kind)
      KIND_SWAP: combine_value = half_b_r;
      KIND_COMPARE: combine_value = combine_equal ? half_c_r : half_a_r;
      default: begin
        unique case (half_control_r.op)
          ATOMIC_ADD: combine_value = combine_sum;
          ATOMIC_CLR, ATOMIC_EOR, ATOMIC_SET: combine_value = half_logic_r;
          ATOMIC_SMAX, ATOMIC_UMAX: combine_value = combine_less ? half_b_r : half_a_r;
          default: combine_value = combine_less ? half_a_r : half_b_r;
        endcase
      end
    endcase
  end

  // Poison the target granule when the operation read poisoned data. A full
  // granule swapped in replaces the old granule, poisoned or not.
  always_comb begin
    combine_derr = half_control_r.old_poisoned || half_control_r.arg_poisoned ||
                   (half_control_r.kind == KIND_COMPARE && combine_equal && half_control_r.swap_poisoned);
    combine_poisoned = combine_derr;
    if (half_control_r.kind == KIND_SWAP && half_control_r.full_granule) begin
      combine_poisoned = half_control_r.arg_poisoned;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= half_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (half_valid_r) begin
      result_carry_r <= half_carry_r;
      result_value_r <= combine_value;
      result_poisoned_r <= combine_poisoned;
      result_derr_r <= combine_derr;
      result_equal_r <= combine_equal;
    end
  end

  // Place the value in its bytes and merge it into the old beat
  assign place_granule = result_value_r << (8 * result_carry_r.offset[2:0]);
  assign place_target = result_carry_r.malformed ? '0 :
                        granule_mask_t'(1) << result_carry_r.offset[4:3];

  always_comb begin
    place_rsp.trk = result_carry_r.trk;
    for (int b = 0; b < BE_W; b++) begin
      place_rsp.data[8*b+:8] = result_carry_r.mask[b] ? place_granule[8*(b%8)+:8] :
                                                        result_carry_r.old_data[8*b+:8];
      place_rsp.ret_data[8*b+:8] = result_carry_r.mask[b] ? result_carry_r.old_data[8*b+:8] : 8'h00;
    end
    place_rsp.poison = (result_carry_r.old_poison & ~place_target) |
                       (result_poisoned_r ? place_target : '0);
    place_rsp.written = result_carry_r.mask;
    place_rsp.ret_poison = result_carry_r.old_poison & place_target;
    place_rsp.compare_equal = result_carry_r.compare && !result_carry_r.malformed && result_equal_r;
    place_rsp.derr = result_derr_r && !result_carry_r.malformed;
    place_rsp.malformed = result_carry_r.malformed;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= result_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_valid_r) begin
      out_r <= place_rsp;
    end
  end

  assign o_valid = out_valid_r;
  assign o_rsp   = out_r;

  // Assertions
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_req.opcode, i_req.op, i_req.size, i_req.offset, i_req.be}
  ));

  a_written_one_operand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !o_rsp.malformed |-> $countones(
      o_rsp.written
  ) inside {1, 2, 4, 8});

  a_malformed_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_rsp.malformed |-> o_rsp.written == '0 && !o_rsp.derr &&
                   o_rsp.ret_poison == '0);

  a_poison_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_rsp.ret_poison != '0 |-> o_rsp.derr);

endmodule
