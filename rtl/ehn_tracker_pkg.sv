// Tracker types and pickers

package ehn_tracker_pkg;

  import ehn_pkg::*;

  typedef logic [TRK_ENTRIES-1:0] entry_vec_t;

  // A DVMOp reaches the tracker only when it is illegal, in the error flow. It
  // gets DBIDResp and Comp apart, sends one data beat and no CompAck.
  function automatic logic is_dvm_op(input req_op_e op);
    return op == REQ_DVM_OP;
  endfunction

  // Step that runs once an entry's expected events are in
  typedef enum logic [2:0] {
    THEN_NONE     = 3'd0,
    THEN_RESULT   = 3'd1,
    THEN_COMPDATA = 3'd2,
    THEN_COMP     = 3'd3,
    THEN_REQUEST  = 3'd4
  } then_e;

  // One-hot to index
  function automatic trk_id_t encode(input entry_vec_t onehot);
    trk_id_t index;
    index = '0;
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      index = index | ({TRK_ID_W{onehot[i]}} & trk_id_t'(i));
    end
    return index;
  endfunction

  // Lowest set bit
  function automatic entry_vec_t first_set(input entry_vec_t value);
    entry_vec_t below;
    below = value;
    for (int span = 1; span < TRK_ENTRIES; span = span * 2) begin
      below = below | (below << span);
    end
    return value & ~(below << 1);
  endfunction

  // Resource that a replay waits for first, the lowest lacked. Waiting in one fixed
  // order keeps two replays from each holding a turn that the other waits for.
  function automatic logic [3:0] wait_first(input logic [3:0] lack);
    return lack & ~{lack[2:0], 1'b0} & ~{lack[1:0], 2'b0} & ~{lack[0], 3'b0};
  endfunction

  // Oldest member of a set of live entries
  function automatic entry_vec_t oldest(input entry_vec_t members,
                                        input entry_vec_t age[TRK_ENTRIES]);
    entry_vec_t result;
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      result[i] = members[i] && ((members & age[i]) == '0);
    end
    return result;
  endfunction

endpackage
