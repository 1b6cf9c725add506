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

  localparam int CHUNK_W = 16;
  localparam int CHUNKS = GRAN_W / CHUNK_W;

  typedef logic [GRAN_W-1:0] value_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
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

  function automatic chunk_t extract_chunk(input beat_t beat, input offset_t offset,
                                           input int chunk);
    value_t value;
    value = extract(beat, offset);
    return value[CHUNK_W*chunk+:CHUNK_W];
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

  // Request register
  logic request_valid_r;
  alu_req_t request_r;

  // Copies of the offset, one for each chunk of each extract, kept apart so
  // that no offset bit drives the shifts of all three operands
  (* keep *) offset_t [CHUNKS-1:0] old_offset_r;
  (* keep *) offset_t [CHUNKS-1:0] arg_offset_r;
  (* keep *) offset_t [CHUNKS-1:0] swap_base_r;

  // Decode
  kind_e decode_kind;
  logic decode_known;
  logic decode_size_ok;
  width_t decode_width;
  offset_t decode_low_bits;
  logic decode_aligned;
  logic [1:0] decode_swap_granule;
  byte_mask_t decode_mask;
  byte_mask_t decode_window;
  byte_mask_t decode_expected_be;
  logic decode_be_ok;
  logic decode_malformed;
  logic decode_signed;
  value_t decode_value_bits;
  value_t decode_old;
  value_t decode_arg;
  value_t decode_swap;
  logic decode_old_sign;
  logic decode_arg_sign;
  value_t decode_extend;
  value_t decode_a;
  value_t decode_b;
  carry_t decode_carry;
  control_t decode_control;

  // Operand stage
  logic operand_valid_r;
  carry_t operand_carry_r;
  control_t operand_control_r;
  logic operand_signed_r;
  value_t operand_a_r;
  value_t operand_b_r;
  value_t operand_c_r;
  chunk_t [CHUNKS-1:0] operand_a_chunk;
  chunk_t [CHUNKS-1:0] operand_b_chunk;
  chunk_t [CHUNKS-1:0] operand_a_order;
  chunk_t [CHUNKS-1:0] operand_b_order;
  value_t operand_logic;

  // Chunk stage
  logic chunk_valid_r;
  carry_t chunk_carry_r;
  control_t chunk_control_r;
  value_t chunk_a_r;
  value_t chunk_b_r;
  value_t chunk_c_r;
  chunk_t [CHUNKS-1:0] chunk_sum_r;
  chunk_t [CHUNKS-1:0] chunk_sum_plus_r;
  logic [CHUNKS-1:0] chunk_out_r;
  logic [CHUNKS-1:0] chunk_out_plus_r;
  logic [CHUNKS-1:0] chunk_less_r;
  logic [CHUNKS-1:0] chunk_equal_r;
  value_t chunk_logic_r;
  logic unused_chunk;
  logic [CHUNKS-1:0] combine_carry_in;
  logic [CHUNKS-1:0] combine_less_upto;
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
  byte_mask_t place_mask;
  granule_mask_t place_target;
  alu_rsp_t place_rsp;

  // Output
  logic out_valid_r;
  alu_rsp_t out_r;

  // Register the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
    end else begin
      request_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      request_r <= i_req;
      old_offset_r <= {CHUNKS{i_req.offset}};
      arg_offset_r <= {CHUNKS{i_req.offset}};
      swap_base_r <= {CHUNKS{i_req.offset}};
    end
  end

  // Decode the request and check its shape
  always_comb begin
    decode_known = 1'b1;
    decode_kind  = KIND_OPERATE;
    unique case (request_r.opcode)
      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD: decode_kind = KIND_OPERATE;
      REQ_ATOMIC_SWAP: decode_kind = KIND_SWAP;
      REQ_ATOMIC_COMPARE: decode_kind = KIND_COMPARE;
      default: decode_known = 1'b0;
    endcase
  end

  always_comb begin
    if (decode_kind == KIND_COMPARE) begin
      decode_size_ok = request_r.size >= 3'd1 && request_r.size <= 3'd4;
      decode_width   = width_t'(request_r.size - 3'd1);
    end else begin
      decode_size_ok = request_r.size <= 3'd3;
      decode_width   = width_t'(request_r.size);
    end
  end

  assign decode_low_bits = (offset_t'(1) << decode_width) - offset_t'(1);
  assign decode_aligned = (request_r.offset & decode_low_bits) == '0;
  assign decode_swap_granule = request_r.offset[4:3] ^ {1'b0, decode_width == 2'd3};
  assign decode_mask = byte_mask_t'(operand_bytes(decode_width)) << request_r.offset;
  assign decode_window = byte_mask_t'(window_bytes(
      decode_width
  )) << (request_r.offset & ~((offset_t'(2) << decode_width) - offset_t'(1)));
  assign decode_expected_be = (decode_kind == KIND_COMPARE) ? decode_window : decode_mask;
  assign decode_be_ok = request_r.be == decode_expected_be;
  assign decode_malformed = !decode_known || !decode_size_ok || !decode_aligned || !decode_be_ok;

  // Extract the operands. Signed max and min extend the sign, every other
  // operation zero-extends.
  assign decode_signed = decode_kind == KIND_OPERATE &&
                         request_r.op inside {ATOMIC_SMAX, ATOMIC_SMIN};
  assign decode_value_bits = value_bits(decode_width);
  assign decode_extend = ~decode_value_bits;

  // Extract each chunk with its own offset copies
  for (genvar k = 0; k < CHUNKS; k++) begin : g_extract
    offset_t swap_offset;
    assign swap_offset = swap_base_r[k] ^ (offset_t'(1) << decode_width);
    assign decode_old[CHUNK_W*k+:CHUNK_W] = extract_chunk(request_r.old_data, old_offset_r[k], k);
    assign decode_arg[CHUNK_W*k+:CHUNK_W] = extract_chunk(request_r.data, arg_offset_r[k], k);
    assign decode_swap[CHUNK_W*k+:CHUNK_W] = extract_chunk(request_r.data, swap_offset, k);
  end

  always_comb begin
    unique case (decode_width)
      2'd0: {decode_old_sign, decode_arg_sign} = {decode_old[7], decode_arg[7]};
      2'd1: {decode_old_sign, decode_arg_sign} = {decode_old[15], decode_arg[15]};
      2'd2: {decode_old_sign, decode_arg_sign} = {decode_old[31], decode_arg[31]};
      default: {decode_old_sign, decode_arg_sign} = {decode_old[63], decode_arg[63]};
    endcase
    decode_a = (decode_old & decode_value_bits) |
               ((decode_signed && decode_old_sign) ? decode_extend : '0);
    decode_b = (decode_arg & decode_value_bits) |
               ((decode_signed && decode_arg_sign) ? decode_extend : '0);
  end

  always_comb begin
    decode_carry.trk = request_r.trk;
    decode_carry.compare = decode_kind == KIND_COMPARE;
    decode_carry.malformed = decode_malformed;
    decode_carry.offset = request_r.offset;
    decode_carry.mask = decode_mask;
    decode_carry.old_data = request_r.old_data;
    decode_carry.old_poison = request_r.old_poison;
    decode_control.kind = decode_kind;
    decode_control.op = request_r.op;
    decode_control.full_granule = decode_width == 2'd3;
    decode_control.old_poisoned = request_r.old_poison[request_r.offset[4:3]];
    decode_control.arg_poisoned = request_r.poison[request_r.offset[4:3]];
    decode_control.swap_poisoned = request_r.poison[decode_swap_granule];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_valid_r <= 1'b0;
    end else begin
      operand_valid_r <= request_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_valid_r) begin
      operand_carry_r <= decode_carry;
      operand_control_r <= decode_control;
      operand_signed_r <= decode_signed;
      operand_a_r <= decode_a;
      operand_b_r <= decode_b;
      operand_c_r <= decode_swap & decode_value_bits;
    end
  end

  // Add and compare 16-bit chunks. Each sum is formed for both carries in,
  // so no stage holds a 64-bit carry chain. Signed order flips the sign bit.
  assign operand_a_chunk = operand_a_r;
  assign operand_b_chunk = operand_b_r;
  assign operand_a_order = operand_a_r ^ {operand_signed_r, {GRAN_W - 1{1'b0}}};
  assign operand_b_order = operand_b_r ^ {operand_signed_r, {GRAN_W - 1{1'b0}}};

  always_comb begin
    unique case (operand_control_r.op)
      ATOMIC_CLR: operand_logic = operand_a_r & ~operand_b_r;
      ATOMIC_SET: operand_logic = operand_a_r | operand_b_r;
      default: operand_logic = operand_a_r ^ operand_b_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
    end else begin
      chunk_valid_r <= operand_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (operand_valid_r) begin
      chunk_carry_r <= operand_carry_r;
      chunk_control_r <= operand_control_r;
      chunk_a_r <= operand_a_r;
      chunk_b_r <= operand_b_r;
      chunk_c_r <= operand_c_r;
      for (int k = 0; k < CHUNKS; k++) begin
        {chunk_out_r[k], chunk_sum_r[k]} <= {1'b0, operand_a_chunk[k]} + {1'b0, operand_b_chunk[k]};
        {chunk_out_plus_r[k], chunk_sum_plus_r[k]} <=
            {1'b0, operand_a_chunk[k]} + {1'b0, operand_b_chunk[k]} + (CHUNK_W + 1)'(1);
        chunk_less_r[k] <= operand_a_order[k] < operand_b_order[k];
        chunk_equal_r[k] <= operand_a_chunk[k] == operand_b_chunk[k];
      end
      chunk_logic_r <= operand_logic;
    end
  end

  // The lowest chunk has no carry in, and the top carry out is dropped
  assign unused_chunk = ^{chunk_sum_plus_r[0], chunk_out_plus_r[0], chunk_out_r[CHUNKS-1],
                          chunk_out_plus_r[CHUNKS-1]};

  // Resolve the chunk carries and orders, then select the new value
  assign combine_carry_in[0] = 1'b0;
  assign combine_sum[CHUNK_W-1:0] = chunk_sum_r[0];
  assign combine_less_upto[0] = chunk_less_r[0];

  for (genvar k = 1; k < CHUNKS; k++) begin : g_chunk
    assign combine_carry_in[k] = combine_carry_in[k-1] ? chunk_out_plus_r[k-1] : chunk_out_r[k-1];
    assign combine_sum[CHUNK_W*k+:CHUNK_W] = combine_carry_in[k] ? chunk_sum_plus_r[k] :
                                                                   chunk_sum_r[k];
    assign combine_less_upto[k] = chunk_less_r[k] || (chunk_equal_r[k] && combine_less_upto[k-1]);
  end

  assign combine_less  = combine_less_upto[CHUNKS-1];
  assign combine_equal = &chunk_equal_r;

  always_comb begin
    combine_value = chunk_a_r;
    unique case (chunk_control_r.kind)
      KIND_SWAP: combine_value = chunk_b_r;
      KIND_COMPARE: combine_value = combine_equal ? chunk_c_r : chunk_a_r;
      default: begin
        unique case (chunk_control_r.op)
          ATOMIC_ADD: combine_value = combine_sum;
          ATOMIC_CLR, ATOMIC_EOR, ATOMIC_SET: combine_value = chunk_logic_r;
          ATOMIC_SMAX, ATOMIC_UMAX: combine_value = combine_less ? chunk_b_r : chunk_a_r;
          default: combine_value = combine_less ? chunk_a_r : chunk_b_r;
        endcase
      end
    endcase
  end

  // Poison the target granule when the operation read poisoned data. A full
  // granule swapped in replaces the old granule, poisoned or not.
  always_comb begin
    combine_derr = chunk_control_r.old_poisoned || chunk_control_r.arg_poisoned ||
                   (chunk_control_r.kind == KIND_COMPARE && combine_equal &&
                    chunk_control_r.swap_poisoned);
    combine_poisoned = combine_derr;
    if (chunk_control_r.kind == KIND_SWAP && chunk_control_r.full_granule) begin
      combine_poisoned = chunk_control_r.arg_poisoned;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= chunk_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chunk_valid_r) begin
      result_carry_r <= chunk_carry_r;
      result_value_r <= combine_value;
      result_poisoned_r <= combine_poisoned;
      result_derr_r <= combine_derr;
      result_equal_r <= combine_equal;
    end
  end

  // Place the value in its bytes and merge it into the old beat
  assign place_granule = result_value_r << (8 * result_carry_r.offset[2:0]);
  assign place_mask = result_carry_r.malformed ? '0 : result_carry_r.mask;
  assign place_target = result_carry_r.malformed ? '0 :
                        granule_mask_t'(1) << result_carry_r.offset[4:3];

  always_comb begin
    place_rsp.trk = result_carry_r.trk;
    for (int b = 0; b < BE_W; b++) begin
      place_rsp.data[8*b+:8] = place_mask[b] ? place_granule[8*(b%8)+:8] :
                                                        result_carry_r.old_data[8*b+:8];
      place_rsp.ret_data[8*b+:8] = place_mask[b] ? result_carry_r.old_data[8*b+:8] : 8'h00;
    end
    place_rsp.poison = (result_carry_r.old_poison & ~place_target) |
                       (result_poisoned_r ? place_target : '0);
    place_rsp.written = place_mask;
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
