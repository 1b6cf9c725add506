// Two-level round-robin arbiter

module ehn_tracker_arb #(
    parameter  int N       = 64,
    parameter  int GROUPS  = 8,
    localparam int MEMBERS = N / GROUPS,
    localparam int IDX_W   = $clog2(N)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  localparam int GROUP_W = $clog2(GROUPS);
  localparam int MEMBER_W = $clog2(MEMBERS);

  typedef logic [GROUPS-1:0] group_vec_t;
  typedef logic [MEMBERS-1:0] member_vec_t;

  // Bit i set when any bit below i is set, in log2 levels
  function automatic group_vec_t group_below(input group_vec_t value);
    group_vec_t result;
    result = value << 1;
    for (int span = 1; span < GROUPS; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  function automatic member_vec_t member_below(input member_vec_t value);
    member_vec_t result;
    result = value << 1;
    for (int span = 1; span < MEMBERS; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // Lowest request above the last grant, else the lowest request
  function automatic group_vec_t pick_group(input group_vec_t req, input group_vec_t above);
    group_vec_t masked;
    masked = req & above;
    return (masked != '0) ? (masked & ~group_below(masked)) : (req & ~group_below(req));
  endfunction

  function automatic member_vec_t pick_member(input member_vec_t req, input member_vec_t above);
    member_vec_t masked;
    masked = req & above;
    return (masked != '0) ? (masked & ~member_below(masked)) : (req & ~member_below(req));
  endfunction

  group_vec_t group_req;
  group_vec_t group_grant;
  group_vec_t group_above_r;
  member_vec_t member_req[GROUPS];
  member_vec_t member_grant[GROUPS];
  member_vec_t member_above_r[GROUPS];
  logic [GROUP_W-1:0] group_idx;
  logic [MEMBER_W-1:0] member_idx[GROUPS];
  logic [MEMBER_W-1:0] grant_member_idx;

  // Pick a member in every group and a group, in parallel
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      member_req[g] = i_req[g*MEMBERS+:MEMBERS];
      group_req[g] = (member_req[g] != '0);
      member_grant[g] = pick_member(member_req[g], member_above_r[g]);
    end
    group_grant = pick_group(group_req, group_above_r);
  end

  // Combine the two choices
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      o_grant[g*MEMBERS+:MEMBERS] = member_grant[g] & {MEMBERS{group_grant[g]}};
    end
  end

  // Encode the grant
  always_comb begin
    group_idx = '0;
    grant_member_idx = '0;
    for (int g = 0; g < GROUPS; g++) begin
      member_idx[g] = '0;
      for (int m = 0; m < MEMBERS; m++) begin
        member_idx[g] = member_idx[g] | ({MEMBER_W{member_grant[g][m]}} & MEMBER_W'(m));
      end
      group_idx = group_idx | ({GROUP_W{group_grant[g]}} & GROUP_W'(g));
      grant_member_idx = grant_member_idx | ({MEMBER_W{group_grant[g]}} & member_idx[g]);
    end
  end

  assign o_valid = (group_req != '0);
  assign o_grant_idx = {group_idx, grant_member_idx};

  // Move the group priority past the granted group, and that group's member priority past its
  // member. The next priorities are worked out from the requests alone, and the advance, which
  // comes late from the tag pipe's ready, only loads them.
  group_vec_t  group_above_nxt;
  member_vec_t member_above_nxt[GROUPS];

  always_comb begin
    group_above_nxt = o_valid ? group_below(group_grant) : group_above_r;
    for (int g = 0; g < GROUPS; g++) begin
      member_above_nxt[g] = group_grant[g] ? member_below(member_grant[g]) : member_above_r[g];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_above_r <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        member_above_r[g] <= '0;
      end
    end else if (i_advance) begin
      group_above_r <= group_above_nxt;
      for (int g = 0; g < GROUPS; g++) begin
        member_above_r[g] <= member_above_nxt[g];
      end
    end
  end

  // Assertions
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_grant[o_grant_idx]);

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_req, i_advance}));

endmodule
