// Atomic unit reference models

package tb_atomic_ref;

  import ehn_pkg::*;

  localparam int BEAT_BYTES = DATA_W / 8;

  // Operand bytes, data bytes sent and where each value sits, or 0 bytes
  // when the request has no legal shape
  typedef struct {
    int bytes;
    int sent;
    int base;
    int target;
    int swap_at;
  } shape_t;

  function automatic shape_t shape_of(input req_op_e opcode, input int size, input int offset);
    shape_t s;
    s.bytes = 0;
    s.sent = 0;
    s.base = 0;
    s.target = offset;
    s.swap_at = offset;
    if (opcode == REQ_ATOMIC_COMPARE) begin
      if (size < 1 || size > 4) return s;
      s.sent  = 1 << size;
      s.bytes = s.sent / 2;
    end else if (opcode inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP}) begin
      if (size > 3) return s;
      s.bytes = 1 << size;
      s.sent  = s.bytes;
    end else begin
      return s;
    end
    if (offset % s.bytes != 0) begin
      s.bytes = 0;
      return s;
    end
    s.base = offset - (offset % s.sent);
    s.swap_at = (offset == s.base) ? offset + s.bytes : s.base;
    return s;
  endfunction

  // Byte enables a well-formed request carries
  function automatic logic [BE_W-1:0] expected_be(input shape_t s);
    logic [BE_W-1:0] be;
    be = '0;
    for (int k = 0; k < BEAT_BYTES; k++) begin
      if (k >= s.base && k < s.base + s.sent) be[k] = 1'b1;
    end
    return be;
  endfunction

  function automatic longint unsigned read_value(input logic [DATA_W-1:0] beat, input int at,
                                                 input int bytes);
    longint unsigned v;
    v = 0;
    for (int k = bytes - 1; k >= 0; k--) begin
      v = (v << 8) | longint'(beat[8*(at+k)+:8]);
    end
    return v;
  endfunction

  function automatic longint signed_value(input longint unsigned v, input int bytes);
    int spare;
    spare = 64 - 8 * bytes;
    return longint'(v << spare) >>> spare;
  endfunction

  function automatic longint unsigned width_mask(input int bytes);
    return (bytes == 8) ? '1 : ((64'd1 << (8 * bytes)) - 1);
  endfunction

  // What the ALU must return for one request
  function automatic alu_rsp_t alu_model(input alu_req_t r);
    alu_rsp_t e;
    shape_t s;
    longint unsigned old_value;
    longint unsigned arg_value;
    longint unsigned swap_value;
    longint unsigned new_value;
    bit equal;
    bit compare;
    bit old_poisoned;
    bit arg_poisoned;
    bit swap_poisoned;
    bit read_poisoned;
    int granule;

    e = '0;
    e.trk = r.trk;
    e.data = r.old_data;
    e.poison = r.old_poison;
    s = shape_of(r.opcode, int'(r.size), int'(r.offset));
    if (s.bytes == 0 || r.be != expected_be(s)) begin
      e.malformed = 1'b1;
      return e;
    end

    compare = r.opcode == REQ_ATOMIC_COMPARE;
    old_value = read_value(r.old_data, s.target, s.bytes);
    arg_value = read_value(r.data, s.target, s.bytes);
    swap_value = read_value(r.data, s.swap_at, s.bytes);
    equal = old_value == arg_value;

    if (r.opcode == REQ_ATOMIC_SWAP) begin
      new_value = arg_value;
    end else if (compare) begin
      new_value = equal ? swap_value : old_value;
    end else begin
      case (r.op)
        ATOMIC_ADD: new_value = (old_value + arg_value) & width_mask(s.bytes);
        ATOMIC_CLR: new_value = old_value & ~arg_value;
        ATOMIC_SET: new_value = old_value | arg_value;
        ATOMIC_EOR: new_value = old_value ^ arg_value;
        ATOMIC_SMAX:
        new_value = (signed_value(old_value, s.bytes) > signed_value(arg_value, s.bytes)) ?
            old_value : arg_value;
        ATOMIC_SMIN:
        new_value = (signed_value(old_value, s.bytes) < signed_value(arg_value, s.bytes)) ?
            old_value : arg_value;
        ATOMIC_UMAX: new_value = (old_value > arg_value) ? old_value : arg_value;
        default: new_value = (old_value < arg_value) ? old_value : arg_value;
      endcase
    end

    for (int k = 0; k < s.bytes; k++) begin
      e.data[8*(s.target+k)+:8] = 8'(new_value >> (8 * k));
      e.ret_data[8*(s.target+k)+:8] = r.old_data[8*(s.target+k)+:8];
      e.written[s.target+k] = 1'b1;
    end

    // Poison: the target granule takes the poison of everything the
    // operation read, except that a swapped-in full granule is new data
    granule = s.target / 8;
    old_poisoned = r.old_poison[granule];
    arg_poisoned = r.poison[granule];
    swap_poisoned = r.poison[s.swap_at/8];
    read_poisoned = old_poisoned || arg_poisoned || (compare && equal && swap_poisoned);
    if (r.opcode == REQ_ATOMIC_SWAP && s.bytes == 8) begin
      e.poison[granule] = arg_poisoned;
    end else begin
      e.poison[granule] = read_poisoned;
    end
    e.ret_poison[granule] = old_poisoned;
    e.derr = read_poisoned;
    e.compare_equal = compare && equal;
    return e;
  endfunction

  // Exclusive monitor: the line each logical processor holds, if any
  class monitor_model;
    bit held[MONITOR_SLOTS];
    line_addr_t line[MONITOR_SLOTS];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (held[s]) held[s] = 1'b0;
    endfunction

    function bit holds(input int slot, input line_addr_t addr);
      return held[slot] && line[slot] == addr;
    endfunction

    function void take(input int slot, input line_addr_t addr);
      held[slot] = 1'b1;
      line[slot] = addr;
    endfunction

    function void drop_line(input line_addr_t addr, input int keep);
      foreach (held[s]) begin
        if (s != keep && holds(s, addr)) held[s] = 1'b0;
      end
    endfunction

    // Apply one request and return EXOK
    function bit apply(input monitor_op_e op, input int slot, input line_addr_t addr,
                       input bit grant);
      bit exok;
      exok = 1'b0;
      case (op)
        MONITOR_EXCL_READ: begin
          take(slot, addr);
          if (grant) drop_line(addr, slot);
        end
        MONITOR_UNIQUE_GRANT: drop_line(addr, slot);
        MONITOR_EXCL_STORE: begin
          if (holds(slot, addr)) begin
            exok = 1'b1;
            drop_line(addr, slot);
          end else begin
            take(slot, addr);
          end
        end
        default: drop_line(addr, -1);
      endcase
      return exok;
    endfunction

    function int holders(input line_addr_t addr);
      int n;
      n = 0;
      foreach (held[s]) n += holds(s, addr);
      return n;
    endfunction
  endclass

endpackage
