// Snoop engine unit testbench

module tb_snoop #(
    parameter bit UDP = 1'b0
);

  import ehn_pkg::*;

  localparam int PIPE = 0;
  localparam int VB = 1;
  localparam int RANDOM_CYCLES = 20000;
  localparam int DONE_LIMIT = 12;
  localparam node_id_t RNF_BASE = 7'h20;
  localparam node_id_t NODE_ID = 7'h05;

  // Clock and reset
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Device under test
  cfg_t cfg;
  logic pipe_valid;
  snp_cmd_t pipe_cmd;
  logic pipe_ready;
  logic vb_valid;
  snp_cmd_t vb_cmd;
  logic vb_ready;
  logic txsnp_valid;
  snp_flit_t txsnp;
  logic txsnp_ready;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic dat_evt_valid;
  db_evt_t dat_evt;
  bit dat_evt_stray;
  logic dat_chk_legal;
  logic abort_valid;
  owner_t abort_owner;
  logic done_valid;
  snp_done_t done;
  logic err_valid;
  err_rpt_t err;
  logic idle;

  ehn_snoop #(
      .UDP(UDP)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_node_id      (NODE_ID),
      .i_pipe_valid   (pipe_valid),
      .i_pipe         (pipe_cmd),
      .o_pipe_ready   (pipe_ready),
      .i_vb_valid     (vb_valid),
      .i_vb           (vb_cmd),
      .o_vb_ready     (vb_ready),
      .o_txsnp_valid  (txsnp_valid),
      .o_txsnp        (txsnp),
      .i_txsnp_ready  (txsnp_ready),
      .i_rsp_valid    (rsp_valid),
      .i_rsp          (rsp),
      .i_dat_evt_valid(dat_evt_valid),
      .i_dat_evt      (dat_evt),
      .i_dat_chk      (dat_evt),
      .o_dat_chk_legal(dat_chk_legal),
      .i_abort_valid  (abort_valid),
      .i_abort_owner  (abort_owner),
      .i_close_valid  (1'b0),
      .i_close_owner  ('0),
      .o_done_valid   (done_valid),
      .o_done         (done),
      .o_err_valid    (err_valid),
      .o_err          (err),
      .o_idle         (idle)
  );

  // Expected flits, per port in take order
  typedef struct {
    snp_flit_t flit;
    int take_cycle;
  } exp_flit_t;

  exp_flit_t exp_q[2][$];

  // Reference model of one owner's gather
  typedef struct {
    bit busy;
    bit taken;
    int port;
    snp_cmd_t cmd;
    int left;
    int data_rn;
    bit data_of[NUM_RNF];
    resp_t resp_of[NUM_RNF];
    resp_err_e err_of[NUM_RNF];
    resp_err_e err1;
    bit fwd_pick;
    resp_t fwd_state;
    bit ptl_pick;
    bit pull;
    snp_result_t exp;
    int take_cycle;
    int first_flit;
    int last_flit;
    int last_resp;
    int release_at;
  } owner_model_t;

  owner_model_t om[OWNERS];

  // Responses waiting to be delivered
  typedef struct {
    int ready_at;
    bit stray;
    rsp_flit_t flit;
  } rsp_item_t;

  typedef struct {
    int ready_at;
    int gap;
    int beats;
    logic first;
    bit stray;
    owner_t owner;
    int src;
    resp_t resp;
    resp_err_e err0;
    resp_err_e err1;
    logic sunk;
    bit ptl;
  } dat_item_t;

  rsp_item_t rsp_list[$];
  dat_item_t dat_list[$];

  // Beats driven in a fixed order, ahead of the random answers
  typedef struct {
    int at;
    bit stray;
    bit answer;
    db_evt_t evt;
  } dat_direct_t;

  dat_direct_t direct_q[$];

  // Last flag of snoop data, set on every second snoop beat of an owner in
  // order of arrival, strays included. The gather pairs beats per sender, so
  // the flag must make no difference.
  bit arrival_odd[OWNERS];
  bit manual_answers;
  int manual_errors;

  // Commands waiting to be offered on each port
  snp_cmd_t send_q[2][$];
  logic offering[2];

  // Test controls
  bit random_on;
  int ready_pct;
  int noise_pct;
  int expect_errors;
  int seen_errors;
  int commands_done;
  int flits_seen;
  int multi_pct;
  int multi_done;
  snp_op_e force_op;
  int force_ret_rn;
  bit force_ret_all;
  int answer_delay;
  int fwd_pct;
  int fwd_done;
  int fwd_none_done;
  int ptl_done;
  int fwd_ptl_done;
  int stash_pct;
  int stash_done;
  int pull_done;

  function automatic resp_err_e worst(input resp_err_e a, input resp_err_e b);
    return (b > a) ? b : a;
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("tb_snoop: ERROR cycle %0d: %s", cycle, what);
  endtask

  // Build a command and its expected result
  function automatic snp_cmd_t make_cmd(input int port, input owner_t owner,
                                        input rnf_vec_t targets, input bit ret_valid,
                                        input int ret_target);
    snp_cmd_t cmd;
    int ret_rn;
    ret_rn = ret_target;
    cmd = '0;
    cmd.owner = owner;
    cmd.addr = line_addr_t'({$urandom(), $urandom()});
    cmd.opcode = (port == VB) ? SNP_CLEAN_INVALID : snp_op_e'($urandom_range(1, 8));
    if (port == PIPE && $urandom_range(0, 99) < fwd_pct) begin
      cmd.opcode = snp_op_e'($urandom_range(int'(SNP_ONCE_FWD), int'(SNP_UNIQUE_FWD)));
    end
    if (port == PIPE && $urandom_range(0, 99) < stash_pct) begin
      cmd.opcode = snp_op_e'($urandom_range(0, 2) == 0 ? int'(SNP_UNIQUE_STASH) :
                             $urandom_range(int'(SNP_STASH_UNIQUE), int'(SNP_STASH_SHARED)));
    end
    if (port == PIPE && force_op != SNP_NOP) cmd.opcode = force_op;
    cmd.targets = targets;
    if (is_fwd(cmd.opcode) || is_stash(cmd.opcode)) begin
      cmd.targets = targets & ~(targets - 1);
      ret_rn = $clog2(cmd.targets);
    end
    cmd.ret_valid = ret_valid;
    cmd.ret_rn = rnf_idx_t'(ret_rn);
    cmd.fwd_nid = node_id_t'($urandom());
    cmd.fwd_txn_id = txn_id_t'($urandom());
    cmd.do_not_go_to_sd = 1'($urandom());
    return cmd;
  endfunction

  function automatic bit is_fwd(input snp_op_e op);
    return op inside {SNP_ONCE_FWD, SNP_CLEAN_FWD, SNP_SHARED_FWD, SNP_NOT_SHARED_DIRTY_FWD,
                      SNP_UNIQUE_FWD};
  endfunction

  function automatic bit is_stash(input snp_op_e op);
    return op inside {SNP_UNIQUE_STASH, SNP_STASH_SHARED, SNP_STASH_UNIQUE};
  endfunction

  // Legal SnpRespFwded answers of the specification: {final state, forwarded state}
  function automatic void fwded_answers(input snp_op_e op, output resp_t final_ok[$],
                                        output resp_t fwd_ok[$]);
    final_ok.delete();
    fwd_ok.delete();
    case (op)
      SNP_ONCE_FWD: begin
        final_ok = '{RESP_UC, RESP_SC, RESP_SD};
        fwd_ok   = '{RESP_I, RESP_I, RESP_I};
      end
      SNP_CLEAN_FWD: begin
        final_ok = '{RESP_SD, RESP_SC, RESP_I};
        fwd_ok   = '{RESP_SC, RESP_SC, RESP_SC};
      end
      SNP_SHARED_FWD, SNP_NOT_SHARED_DIRTY_FWD: begin
        final_ok = '{RESP_SD, RESP_SC, RESP_I, RESP_I, RESP_I};
        fwd_ok   = '{RESP_SC, RESP_SC, RESP_SC, RESP_UD_PD, RESP_UC};
      end
      SNP_UNIQUE_FWD: begin
        final_ok = '{RESP_I, RESP_I};
        fwd_ok   = '{RESP_UC, RESP_UD_PD};
      end
      default: ;
    endcase
  endfunction

  function automatic bit fwded_is_legal(input snp_op_e op, input resp_t final_state,
                                        input resp_t fwd_state);
    resp_t final_ok[$];
    resp_t fwd_ok  [$];
    fwded_answers(op, final_ok, fwd_ok);
    foreach (final_ok[i]) if (final_ok[i] == final_state && fwd_ok[i] == fwd_state) return 1'b1;
    return 1'b0;
  endfunction

  // Legal answers of the specification, by snoop and by whether the target was asked for data
  function automatic void legal_answers(input snp_op_e op, input bit asked, output resp_t rsp_ok[$],
                                        output resp_t data_ok[$]);
    rsp_ok.delete();
    data_ok.delete();
    case (op)
      SNP_ONCE: begin
        rsp_ok = '{RESP_I};
        if (asked) data_ok = '{RESP_UC, RESP_SC, RESP_SD};
      end
      SNP_CLEAN: begin
        rsp_ok = '{RESP_I};
        if (asked) data_ok = '{RESP_SD, RESP_SC, RESP_I};
      end
      SNP_SHARED, SNP_NOT_SHARED_DIRTY: begin
        rsp_ok = '{RESP_I};
        if (asked) data_ok = '{RESP_SD, RESP_SC, RESP_I, RESP_I_PD};
      end
      SNP_UNIQUE: begin
        rsp_ok = '{RESP_I};
        if (asked) data_ok = '{RESP_I, RESP_I_PD};
      end
      SNP_CLEAN_INVALID: begin
        rsp_ok  = '{RESP_I};
        data_ok = '{RESP_I_PD};
      end
      SNP_CLEAN_SHARED: begin
        rsp_ok  = '{RESP_UC, RESP_SC, RESP_I};
        data_ok = '{RESP_UD_PD, RESP_SC_PD};
      end
      SNP_MAKE_INVALID: rsp_ok = '{RESP_I};
      SNP_ONCE_FWD, SNP_CLEAN_FWD, SNP_SHARED_FWD, SNP_NOT_SHARED_DIRTY_FWD, SNP_UNIQUE_FWD:
      rsp_ok = '{RESP_I};
      SNP_UNIQUE_STASH, SNP_STASH_SHARED, SNP_STASH_UNIQUE:
      rsp_ok = '{RESP_I, RESP_SC, RESP_UC, RESP_SD};
      default: ;
    endcase
  endfunction

  // Partial data from an owner in UDP: it keeps the line only for SnpOnce,
  // and otherwise passes it dirty and invalidates
  function automatic void ptl_answers(input snp_op_e op, input bit asked, output resp_t ptl_ok[$]);
    ptl_ok.delete();
    case (op)
      SNP_ONCE, SNP_ONCE_FWD: if (asked) ptl_ok = '{RESP_UC};
      SNP_CLEAN, SNP_SHARED, SNP_NOT_SHARED_DIRTY, SNP_UNIQUE, SNP_CLEAN_FWD, SNP_SHARED_FWD,
      SNP_NOT_SHARED_DIRTY_FWD, SNP_UNIQUE_FWD:
      if (asked) ptl_ok = '{RESP_I_PD};
      SNP_CLEAN_INVALID, SNP_CLEAN_SHARED: ptl_ok = '{RESP_I_PD};
      default: ;
    endcase
  endfunction

  function automatic bit ptl_is_legal(input snp_op_e op, input bit asked, input resp_t resp);
    resp_t ptl_ok[$];
    ptl_answers(op, asked, ptl_ok);
    return UDP && (resp inside {ptl_ok});
  endfunction

  function automatic bit is_legal(input snp_op_e op, input bit asked, input bit data,
                                  input resp_t resp);
    resp_t rsp_ok [$];
    resp_t data_ok[$];
    legal_answers(op, asked, rsp_ok, data_ok);
    if (data) return resp inside {data_ok};
    return resp inside {rsp_ok};
  endfunction

  function automatic bit asked_for_data(input snp_cmd_t cmd, input int k);
    return cmd.ret_valid && (cmd.ret_all || int'(cmd.ret_rn) == k);
  endfunction

  // Rank of a data answer as the reported source: dirty, then kept unique or SD, then clean
  function automatic int rank_of(input resp_t r);
    return r[2] ? 3 : r[1] ? 2 : 1;
  endfunction

  // Choose every target's legal answer and merge them as the specification says
  function automatic void plan_answers(input owner_t owner);
    snp_cmd_t cmd;
    int n;
    int list[$];
    int senders[$];
    resp_t rsp_ok[$];
    resp_t data_ok[$];
    resp_t pick[$];
    bit multi;
    cmd = om[owner].cmd;
    for (int k = 0; k < NUM_RNF; k++) begin
      if (cmd.targets[k]) list.push_back(k);
    end
    n = list.size();
    om[owner].left = n;
    om[owner].data_rn = -1;
    for (int k = 0; k < NUM_RNF; k++) om[owner].data_of[k] = 1'b0;

    // Targets that may send data
    foreach (list[i]) begin
      legal_answers(cmd.opcode, asked_for_data(cmd, list[i]), rsp_ok, data_ok);
      if (data_ok.size() != 0) senders.push_back(list[i]);
    end

    // One main sender. Several senders only where a dirty or kept answer ranks
    // first, so the result names one source whatever the arrival order.
    if (senders.size() != 0 && $urandom_range(0, 99) < (cmd.ret_valid ? 70 : 30)) begin
      om[owner].data_rn = senders[$urandom_range(0, senders.size()-1)];
      if (cmd.ret_valid && !cmd.ret_all) om[owner].data_rn = int'(cmd.ret_rn);
      if (!(om[owner].data_rn inside {senders})) om[owner].data_rn = -1;
    end
    // An owner in UDP answers a forwarding snoop with partial data and does not forward
    if (UDP && is_fwd(
            cmd.opcode
        ) && cmd.ret_valid && !cmd.ret_all && cmd.targets[cmd.ret_rn] && $urandom_range(
            0, 99
        ) < 25) begin
      om[owner].data_rn = int'(cmd.ret_rn);
    end
    om[owner].ptl_pick = 1'b0;
    if (om[owner].data_rn >= 0 && UDP) begin
      resp_t ptl_ok[$];
      ptl_answers(cmd.opcode, asked_for_data(cmd, om[owner].data_rn), ptl_ok);
      om[owner].ptl_pick = (ptl_ok.size() != 0) &&
          (is_fwd(cmd.opcode) || $urandom_range(0, 99) < 30);
      if (is_fwd(cmd.opcode) && !om[owner].ptl_pick) om[owner].data_rn = -1;
    end
    if (om[owner].data_rn >= 0 && !om[owner].ptl_pick && senders.size() > 1 && $urandom_range(
            0, 99
        ) < multi_pct) begin
      foreach (senders[i]) begin
        if (senders[i] != om[owner].data_rn && $urandom_range(0, 1) == 0) begin
          legal_answers(cmd.opcode, asked_for_data(cmd, senders[i]), rsp_ok, data_ok);
          if (RESP_I inside {data_ok} || RESP_SC inside {data_ok})
            om[owner].data_of[senders[i]] = 1'b1;
        end
      end
    end

    om[owner].exp = '0;
    om[owner].exp.resp_err = RESP_ERR_OK;
    om[owner].pull = 1'b0;
    om[owner].fwd_pick = 1'b0;
    om[owner].fwd_state = RESP_I;
    multi = 1'b0;
    for (int k = 0; k < NUM_RNF; k++) multi |= om[owner].data_of[k];
    if (om[owner].data_rn >= 0) om[owner].data_of[om[owner].data_rn] = 1'b1;
    foreach (list[i]) begin
      int k;
      resp_t r;
      resp_err_e e;
      k = list[i];
      e = ($urandom_range(0, 99) < 5) ? RESP_ERR_DERR : RESP_ERR_OK;
      legal_answers(cmd.opcode, asked_for_data(cmd, k), rsp_ok, data_ok);
      if (k == om[owner].data_rn && om[owner].ptl_pick) begin
        ptl_answers(cmd.opcode, asked_for_data(cmd, k), pick);
        r = pick[$urandom_range(0, pick.size()-1)];
        om[owner].err1 = ($urandom_range(0, 99) < 5) ? RESP_ERR_DERR : RESP_ERR_OK;
        om[owner].exp.got_data = 1'b1;
        om[owner].exp.data_pd = r[2];
        om[owner].exp.data_resp = r;
        om[owner].exp.data_src = rnf_idx_t'(k);
        om[owner].exp.data_ptl = 1'b1;
        om[owner].exp.resp_err = worst(om[owner].exp.resp_err, om[owner].err1);
      end else if (k == om[owner].data_rn) begin
        pick = data_ok;
        if (multi) pick = data_ok.find(x) with (rank_of(x) > 1);
        if (pick.size() == 0) pick = data_ok;
        r = pick[$urandom_range(0, pick.size()-1)];
        om[owner].err1 = ($urandom_range(0, 99) < 5) ? RESP_ERR_DERR : RESP_ERR_OK;
        om[owner].exp.got_data = 1'b1;
        om[owner].exp.data_pd = r[2];
        om[owner].exp.data_resp = r;
        om[owner].exp.data_src = rnf_idx_t'(k);
        om[owner].exp.resp_err = worst(om[owner].exp.resp_err, om[owner].err1);
      end else if (om[owner].data_of[k]) begin
        pick = data_ok.find(x) with (x inside {RESP_I, RESP_SC});
        r = pick[$urandom_range(0, pick.size()-1)];
        om[owner].exp.resp_err = worst(om[owner].exp.resp_err, om[owner].err1);
      end else if (is_fwd(cmd.opcode) && $urandom_range(0, 99) < 70) begin
        resp_t final_ok[$];
        resp_t fwd_ok[$];
        int c;
        fwded_answers(cmd.opcode, final_ok, fwd_ok);
        c = $urandom_range(0, final_ok.size() - 1);
        r = final_ok[c];
        om[owner].fwd_pick = 1'b1;
        om[owner].fwd_state = fwd_ok[c];
        om[owner].exp.fwded = 1'b1;
        om[owner].exp.fwd_state = fwd_ok[c];
      end else begin
        r = rsp_ok[$urandom_range(0, rsp_ok.size()-1)];
        if (is_stash(cmd.opcode) && r == RESP_I && $urandom_range(0, 1) == 0) begin
          om[owner].pull = 1'b1;
          om[owner].exp.data_pull = 1'b1;
        end
      end
      om[owner].resp_of[k] = r;
      om[owner].err_of[k] = e;
      om[owner].exp.resp_err = worst(om[owner].exp.resp_err, e);
      if (r[1:0] != 2'b00) om[owner].exp.kept[k] = 1'b1;
      if (r[1:0] == 2'b11) begin
        om[owner].exp.sd_kept  = 1'b1;
        om[owner].exp.sd_owner = rnf_idx_t'(k);
      end
    end
  endfunction

  // Forget an owner's previous command
  function automatic void clear_owner(input int o);
    om[o].busy = 1'b0;
    om[o].taken = 1'b0;
    om[o].port = 0;
    om[o].cmd = '0;
    om[o].left = 0;
    om[o].data_rn = -1;
    for (int k = 0; k < NUM_RNF; k++) om[o].data_of[k] = 1'b0;
    for (int k = 0; k < NUM_RNF; k++) begin
      om[o].resp_of[k] = RESP_I;
      om[o].err_of[k]  = RESP_ERR_OK;
    end
    om[o].err1 = RESP_ERR_OK;
    om[o].fwd_pick = 1'b0;
    om[o].fwd_state = RESP_I;
    om[o].ptl_pick = 1'b0;
    om[o].pull = 1'b0;
    om[o].exp = '0;
    om[o].take_cycle = 0;
    om[o].first_flit = -1;
    om[o].last_flit = 0;
    om[o].last_resp = 0;
  endfunction

  // Random target sets, from one node to all 32
  function automatic rnf_vec_t random_targets();
    rnf_vec_t t;
    int mode;
    mode = $urandom_range(0, 9);
    t = '0;
    if (mode < 5) begin
      t[$urandom_range(0, NUM_RNF-1)] = 1'b1;
    end else if (mode < 8) begin
      int n;
      n = $urandom_range(2, 6);
      for (int i = 0; i < n; i++) t[$urandom_range(0, NUM_RNF-1)] = 1'b1;
    end else if (mode < 9) begin
      t = rnf_vec_t'({$urandom(), $urandom()});
      if (t == '0) t[0] = 1'b1;
    end else begin
      t = '1;
    end
    return t;
  endfunction

  // Queue a new command on a port for a free owner
  function automatic int new_command(input int port, input rnf_vec_t targets, input int ret_mode);
    int lo;
    int hi;
    int pick;
    int free_list[$];
    bit ret_valid;
    int ret_rn;
    int list[$];
    lo = (port == VB) ? TRK_ENTRIES : 0;
    hi = (port == VB) ? OWNERS - 1 : TRK_ENTRIES - 1;
    for (int o = lo; o <= hi; o++) begin
      if (!om[o].busy && cycle >= om[o].release_at) free_list.push_back(o);
    end
    if (free_list.size() == 0) return -1;
    pick = free_list[$urandom_range(0, free_list.size()-1)];
    for (int k = 0; k < NUM_RNF; k++) begin
      if (targets[k]) list.push_back(k);
    end
    ret_valid = (port == PIPE) && (ret_mode == 1 || (ret_mode < 0 && $urandom_range(0, 99) < 40));
    ret_rn = list[$urandom_range(0, list.size()-1)];
    if (force_ret_rn >= 0) ret_rn = force_ret_rn;
    clear_owner(pick);
    om[pick].busy = 1'b1;
    om[pick].port = port;
    om[pick].cmd = make_cmd(port, owner_t'(pick), targets, ret_valid, ret_rn);
    om[pick].cmd.ret_all = ret_valid &&
        (force_ret_all || (force_ret_rn < 0 && $urandom_range(0, 3) == 0));
    if (is_stash(om[pick].cmd.opcode)) begin
      om[pick].cmd.ret_valid = 1'b0;
      om[pick].cmd.ret_all   = 1'b0;
    end
    om[pick].first_flit = -1;
    plan_answers(owner_t'(pick));
    send_q[port].push_back(om[pick].cmd);
    return pick;
  endfunction

  // Record a taken command's flits in target order
  function automatic void record_take(input int port, input snp_cmd_t cmd);
    exp_flit_t e;
    om[cmd.owner].taken = 1'b1;
    om[cmd.owner].take_cycle = cycle;
    for (int k = 0; k < NUM_RNF; k++) begin
      if (cmd.targets[k]) begin
        e.flit = '0;
        e.flit.qos = '0;
        e.flit.tgt_id = RNF_BASE + node_id_t'(k);
        e.flit.src_id = NODE_ID;
        e.flit.txn_id = txn_id_t'(cmd.owner);
        e.flit.fwd_nid = cmd.fwd_nid;
        e.flit.fwd_txn_id = cmd.fwd_txn_id;
        e.flit.opcode = cmd.opcode;
        e.flit.addr = {cmd.addr, 3'b000};
        e.flit.ret_to_src = cmd.ret_valid && !is_fwd(cmd.opcode) && !is_stash(cmd.opcode) &&
            (cmd.ret_all || cmd.ret_rn == rnf_idx_t'(k));
        e.flit.do_not_go_to_sd = cmd.do_not_go_to_sd;
        e.take_cycle = cycle;
        exp_q[port].push_back(e);
      end
    end
  endfunction

  // Schedule the answer of one snooped node
  function automatic void schedule_answer(input owner_t owner, input int k);
    int delay;
    if (manual_answers) return;
    delay = ($urandom_range(0, 3) == 0) ? $urandom_range(20, 60) : $urandom_range(1, 12);
    if (answer_delay > 0) delay = answer_delay;
    if (om[owner].data_of[k]) begin
      dat_item_t d;
      d.ready_at = cycle + delay;
      d.gap = $urandom_range(0, 5);
      d.beats = 0;
      d.first = 1'($urandom());
      d.stray = 1'b0;
      d.owner = owner;
      d.src = k;
      d.resp = om[owner].resp_of[k];
      d.err0 = om[owner].err_of[k];
      d.err1 = om[owner].err1;
      d.sunk = 1'($urandom());
      d.ptl = om[owner].ptl_pick && (k == om[owner].data_rn);
      dat_list.push_back(d);
    end else begin
      rsp_item_t r;
      r.ready_at = cycle + delay;
      r.stray = 1'b0;
      r.flit = '0;
      r.flit.tgt_id = NODE_ID;
      r.flit.src_id = RNF_BASE + node_id_t'(k);
      r.flit.txn_id = txn_id_t'(owner);
      r.flit.opcode = om[owner].fwd_pick ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
      r.flit.resp = om[owner].resp_of[k];
      r.flit.fwd_state = om[owner].fwd_pick ? om[owner].fwd_state : RESP_I;
      r.flit.resp_err = om[owner].err_of[k];
      r.flit.data_pull = om[owner].pull;
      rsp_list.push_back(r);
    end
  endfunction

  // Check one flit against the head of its port
  task automatic check_flit();
    int port;
    owner_t owner;
    node_id_t offset;
    int k;
    port = (txsnp.txn_id >= txn_id_t'(TRK_ENTRIES)) ? VB : PIPE;
    checks++;
    if (exp_q[port].size() == 0) begin
      fail($sformatf("unexpected flit txn %0d tgt %0d", txsnp.txn_id, txsnp.tgt_id));
      return;
    end
    if (txsnp !== exp_q[port][0].flit) begin
      fail($sformatf(
           "flit mismatch port %0d: got txn %0d tgt %0d ret %0d, want txn %0d tgt %0d ret %0d",
           port,
           txsnp.txn_id,
           txsnp.tgt_id,
           txsnp.ret_to_src,
           exp_q[port][0].flit.txn_id,
           exp_q[port][0].flit.tgt_id,
           exp_q[port][0].flit.ret_to_src
           ));
    end
    void'(exp_q[port].pop_front());
    owner = owner_t'(txsnp.txn_id);
    offset = txsnp.tgt_id - RNF_BASE;
    k = int'(offset);
    if (om[owner].first_flit < 0) om[owner].first_flit = cycle;
    om[owner].last_flit = cycle;
    flits_seen++;
    schedule_answer(owner, k);
  endtask

  // Check a gather result against the model
  task automatic check_done();
    owner_t o;
    snp_result_t got;
    snp_result_t want;
    o = done.owner;
    got = done.result;
    want = om[o].exp;
    checks++;
    if (int'(o) >= OWNERS || !om[o].busy || !om[o].taken) begin
      fail($sformatf("done for idle owner %0d", o));
      return;
    end
    if (om[o].left != 0) begin
      fail($sformatf("done for owner %0d with %0d answers outstanding", o, om[o].left));
    end
    if (cycle - om[o].last_resp > DONE_LIMIT) begin
      fail($sformatf(
           "done for owner %0d came %0d cycles after its last answer", o, cycle - om[o].last_resp));
    end
    if (got.kept !== want.kept || got.sd_kept !== want.sd_kept || got.got_data !== want.got_data ||
        got.resp_err !== want.resp_err || got.fwded !== want.fwded ||
        got.data_pull !== want.data_pull ||
        (want.fwded && got.fwd_state !== want.fwd_state) ||
        (want.sd_kept && got.sd_owner !== want.sd_owner) ||
        (want.got_data && (got.data_pd !== want.data_pd || got.data_resp !== want.data_resp ||
                           got.data_src !== want.data_src || got.data_ptl !== want.data_ptl))) begin
      fail($sformatf(
           "owner %0d result: got kept %h sd %0d/%0d data %0d pd %0d resp %0d src %0d err %0d pull %0d; want kept %h sd %0d/%0d data %0d pd %0d resp %0d src %0d err %0d pull %0d",
           o,
           got.kept,
           got.sd_kept,
           got.sd_owner,
           got.got_data,
           got.data_pd,
           got.data_resp,
           got.data_src,
           got.resp_err,
           got.data_pull,
           want.kept,
           want.sd_kept,
           want.sd_owner,
           want.got_data,
           want.data_pd,
           want.data_resp,
           want.data_src,
           want.resp_err,
           want.data_pull
           ));
    end
    om[o].busy = 1'b0;
    om[o].release_at = cycle + $urandom_range(0, 8);
    commands_done++;
    if (want.data_ptl) ptl_done++;
    if (is_stash(om[o].cmd.opcode)) begin
      stash_done++;
      if (want.data_pull) pull_done++;
    end
    if (is_fwd(om[o].cmd.opcode)) begin
      if (want.fwded) fwd_done++;
      else fwd_none_done++;
      if (want.data_ptl) fwd_ptl_done++;
    end
    begin
      int senders;
      senders = 0;
      for (int k = 0; k < NUM_RNF; k++) senders += om[o].data_of[k];
      if (senders > 1) multi_done++;
    end
  endtask

  // Deliver at most one RSP and one DAT event per cycle, in random order
  task automatic drive_answers();
    int ready_rsp[$];
    int ready_dat[$];
    rsp_valid <= 1'b0;
    rsp <= '0;
    dat_evt_valid <= 1'b0;
    dat_evt <= '0;
    dat_evt_stray <= 1'b0;
    foreach (rsp_list[i]) if (rsp_list[i].ready_at <= cycle) ready_rsp.push_back(i);
    foreach (dat_list[i]) if (dat_list[i].ready_at <= cycle) ready_dat.push_back(i);

    if (ready_rsp.size() > 0 && $urandom_range(0, 99) < 80) begin
      int i;
      owner_t o;
      i = ready_rsp[$urandom_range(0, ready_rsp.size()-1)];
      o = owner_t'(rsp_list[i].flit.txn_id);
      rsp_valid <= 1'b1;
      rsp <= rsp_list[i].flit;
      if (!rsp_list[i].stray) begin
        om[o].left--;
        om[o].last_resp = cycle;
      end
      rsp_list.delete(i);
    end else if ($urandom_range(0, 99) < noise_pct) begin
      rsp_flit_t n;
      n = '0;
      n.opcode = ($urandom_range(0, 1) == 0) ? RSP_COMP_ACK : RSP_COMP_DBID_RESP;
      n.txn_id = txn_id_t'($urandom_range(0, 255));
      n.src_id = RNF_BASE + node_id_t'($urandom_range(0, 31));
      rsp_valid <= 1'b1;
      rsp <= n;
    end

    if (direct_q.size() > 0 && direct_q[0].at <= cycle) begin
      db_evt_t e;
      e = direct_q[0].evt;
      e.last = arrival_odd[e.owner];
      arrival_odd[e.owner] = !arrival_odd[e.owner];
      dat_evt_valid <= 1'b1;
      dat_evt <= e;
      dat_evt_stray <= direct_q[0].stray;
      if (direct_q[0].answer) begin
        om[e.owner].left--;
        om[e.owner].last_resp = cycle;
      end
      void'(direct_q.pop_front());
    end else if (ready_dat.size() > 0 && $urandom_range(0, 99) < 80) begin
      int i;
      db_evt_t e;
      i = ready_dat[$urandom_range(0, ready_dat.size()-1)];
      e = '0;
      e.owner = dat_list[i].owner;
      e.opcode = dat_list[i].ptl ? DAT_SNP_RESP_DATA_PTL : DAT_SNP_RESP_DATA;
      e.resp = dat_list[i].resp;
      e.resp_err = (dat_list[i].beats == 0) ? dat_list[i].err0 : dat_list[i].err1;
      e.data_id = (dat_list[i].beats == 0) ? dat_list[i].first : !dat_list[i].first;
      e.last = arrival_odd[e.owner];
      arrival_odd[e.owner] = !arrival_odd[e.owner];
      e.sunk = dat_list[i].sunk;
      e.src_id = RNF_BASE + node_id_t'(dat_list[i].src);
      dat_evt_valid <= 1'b1;
      dat_evt <= e;
      dat_evt_stray <= dat_list[i].stray;
      if (dat_list[i].beats == 1) begin
        if (!dat_list[i].stray) begin
          om[e.owner].left--;
          om[e.owner].last_resp = cycle;
        end
        dat_list.delete(i);
      end else begin
        dat_list[i].beats = 1;
        dat_list[i].ready_at = cycle + 1 + dat_list[i].gap;
      end
    end else if ($urandom_range(0, 99) < noise_pct) begin
      db_evt_t n;
      n = '0;
      n.opcode = ($urandom_range(0, 1) == 0) ? DAT_COMP_DATA : DAT_COPY_BACK_WR_DATA;
      n.owner = owner_t'($urandom_range(0, OWNERS - 1));
      n.last = 1'($urandom());
      n.src_id = node_id_t'($urandom());
      dat_evt_valid <= 1'b1;
      dat_evt <= n;
    end
  endtask

  // Offer queued commands, holding each until taken
  task automatic drive_ports();
    for (int p = 0; p < 2; p++) begin
      if (!offering[p] && send_q[p].size() > 0) begin
        offering[p] = 1'b1;
      end
    end
    pipe_valid <= offering[PIPE];
    pipe_cmd <= offering[PIPE] ? send_q[PIPE][0] : '0;
    vb_valid <= offering[VB];
    vb_cmd <= offering[VB] ? send_q[VB][0] : '0;
  endtask

  // Main checker and driver, on every rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      drive_ports();
      rsp_valid <= 1'b0;
      dat_evt_valid <= 1'b0;
      cycle <= cycle + 1;
    end else begin
      // Flits: order, content and rate
      if (txsnp_valid && txsnp_ready) begin
        check_flit();
      end
      for (int p = 0; p < 2; p++) begin
        if (exp_q[p].size() > 0 && exp_q[p][0].take_cycle < cycle && !txsnp_valid) begin
          fail($sformatf("port %0d has a queued flit but no flit is offered", p));
        end
      end

      // Verdict on snoop data before the data buffer writes it
      if (dat_evt_valid && (dat_evt.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL})) begin
        checks++;
        if (dat_chk_legal !== !dat_evt_stray) begin
          fail($sformatf(
               "snoop data of owner %0d from node %0d resp %0d judged %s",
               dat_evt.owner,
               dat_evt.src_id,
               dat_evt.resp,
               dat_chk_legal ? "legal" : "illegal"
               ));
        end
      end

      // Results and errors
      if (done_valid) begin
        check_done();
      end
      if (err_valid) begin
        seen_errors++;
        if (seen_errors > expect_errors) begin
          fail($sformatf("unexpected protocol error, info %h", err.info));
        end
      end

      // Commands taken this cycle
      if (pipe_valid && pipe_ready) begin
        record_take(PIPE, pipe_cmd);
        void'(send_q[PIPE].pop_front());
        offering[PIPE] = 1'b0;
      end
      if (vb_valid && vb_ready) begin
        record_take(VB, vb_cmd);
        void'(send_q[VB].pop_front());
        offering[VB] = 1'b0;
      end

      // New random work
      if (random_on) begin
        if (send_q[PIPE].size() < 2 && $urandom_range(0, 99) < 35) begin
          void'(new_command(PIPE, random_targets(), -1));
        end
        if (send_q[VB].size() < 2 && $urandom_range(0, 99) < 10) begin
          void'(new_command(VB, random_targets(), 0));
        end
      end

      drive_ports();
      drive_answers();
      txsnp_ready <= ($urandom_range(0, 99) < ready_pct);
      cycle <= cycle + 1;
    end
  end

  // Wait until every command has finished
  task automatic drain(input int limit);
    int start;
    start = cycle;
    while (cycle - start < limit) begin
      bit busy;
      busy = (send_q[PIPE].size() != 0) || (send_q[VB].size() != 0) || offering[PIPE] ||
             offering[VB];
      foreach (om[o]) busy |= om[o].busy;
      if (!busy) break;
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // Drop every command and answer, as a reset does
  function automatic void clear_model();
    foreach (om[o]) begin
      clear_owner(o);
      om[o].release_at = 0;
    end
    for (int p = 0; p < 2; p++) begin
      exp_q[p].delete();
      send_q[p].delete();
      offering[p] = 1'b0;
    end
    rsp_list.delete();
    dat_list.delete();
    direct_q.delete();
    foreach (arrival_odd[o]) arrival_odd[o] = 1'b0;
  endfunction

  function automatic int busy_owners();
    int n;
    n = 0;
    foreach (om[o]) n += om[o].busy;
    return n;
  endfunction

  // Push one stray answer, outside the model
  task automatic inject_rsp(input owner_t owner, input node_id_t src, input resp_t resp);
    rsp_flit_t r;
    r = '0;
    r.tgt_id = NODE_ID;
    r.src_id = src;
    r.txn_id = txn_id_t'(owner);
    r.opcode = RSP_SNP_RESP;
    r.resp = resp;
    rsp_list.push_back('{ready_at: cycle, stray: 1'b1, flit: r});
  endtask

  task automatic expect_error(input string what);
    int prior;
    int start;
    prior = seen_errors;
    expect_errors++;
    start = cycle;
    while (seen_errors == prior && cycle - start < 10) @(posedge clk);
    checks++;
    if (seen_errors == prior) fail($sformatf("no protocol error for %s", what));
    else $display("tb_snoop: protocol error logged for %s", what);
  endtask

  task automatic expect_n_errors(input int count, input string what);
    int prior;
    int start;
    prior = seen_errors;
    expect_errors += count;
    start = cycle;
    while (seen_errors < prior + count && cycle - start < 12) @(posedge clk);
    checks++;
    if (seen_errors < prior + count) begin
      fail($sformatf("%0d of %0d protocol errors for %s", seen_errors - prior, count, what));
    end else begin
      $display("tb_snoop: protocol error logged for %s", what);
    end
  endtask


  // Queue one snoop data beat for a fixed cycle. A node index past the RN-F
  // range names an I/O node. The second beat of a legal message is its answer.
  function automatic void direct_beat(input int at, input owner_t owner, input int src,
                                      input dat_op_e opcode, input resp_t resp, input logic data_id,
                                      input bit stray, input bit answer);
    dat_direct_t d;
    d.at = at;
    d.stray = stray;
    d.answer = answer;
    d.evt = '0;
    d.evt.owner = owner;
    d.evt.opcode = opcode;
    d.evt.resp = resp;
    d.evt.data_id = data_id;
    d.evt.src_id = RNF_BASE + node_id_t'(src);
    direct_q.push_back(d);
  endfunction

  // Open a gather whose answers the case drives itself, and wait until every
  // snoop has left. The beat parity starts even, as after a line is taken.
  task automatic open_manual(input snp_op_e op, input rnf_vec_t targets, input bit ret_all,
                             input int ret_rn, output int o);
    manual_answers = 1'b1;
    force_op = op;
    force_ret_all = ret_all;
    force_ret_rn = ret_rn;
    o = new_command(PIPE, targets, 1);
    force_op = SNP_NOP;
    force_ret_all = 1'b0;
    force_ret_rn = -1;
    while (!om[o].taken || exp_q[PIPE].size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    arrival_odd[o] = 1'b0;
    om[o].exp = '0;
    om[o].exp.resp_err = RESP_ERR_OK;
    manual_errors = seen_errors;
  endtask

  // Wait for a manual gather's result and its expected protocol errors
  task automatic close_manual(input int o, input int strays, input string what);
    int start;
    start = cycle;
    while ((om[o].busy || direct_q.size() != 0) && cycle - start < 200) @(posedge clk);
    repeat (4) @(posedge clk);
    checks++;
    if (om[o].busy) fail($sformatf("%s: no result", what));
    checks++;
    if (seen_errors != manual_errors + strays) begin
      fail($sformatf("%s: %0d of %0d protocol errors", what, seen_errors - manual_errors, strays));
    end
    manual_answers = 1'b0;
  endtask

  // The four beats of two senders, in every interleaving and beat order
  task automatic interleave_cases(input snp_op_e op, input int a, input resp_t a_resp, input int b,
                                  input resp_t b_resp, input string what);
    int orders;
    orders = 0;
    for (int mask = 0; mask < 16; mask++) begin
      int count;
      count = 0;
      for (int i = 0; i < 4; i++) count += mask[i];
      if (count != 2) continue;
      for (int flip = 0; flip < 4; flip++) begin
        int o;
        int seen_a;
        int seen_b;
        int first_done;
        open_manual(op, (rnf_vec_t'(1) << a) | (rnf_vec_t'(1) << b), 1'b1, a, o);
        seen_a = 0;
        seen_b = 0;
        first_done = -1;
        for (int i = 0; i < 4; i++) begin
          if (mask[i]) begin
            direct_beat(cycle + 2 + i, owner_t'(o), b, DAT_SNP_RESP_DATA, b_resp,
                        1'(seen_b) ^ flip[1], 1'b0, seen_b == 1);
            seen_b++;
            if (seen_b == 2 && first_done < 0) first_done = b;
          end else begin
            direct_beat(cycle + 2 + i, owner_t'(o), a, DAT_SNP_RESP_DATA, a_resp,
                        1'(seen_a) ^ flip[0], 1'b0, seen_a == 1);
            seen_a++;
            if (seen_a == 2 && first_done < 0) first_done = a;
          end
        end

        // Kept and SD holders by state, and the source by rank, the first
        // message to complete winning a tie
        if (a_resp[1:0] != 2'b00) om[o].exp.kept[a] = 1'b1;
        if (b_resp[1:0] != 2'b00) om[o].exp.kept[b] = 1'b1;
        if (a_resp == RESP_SD || b_resp == RESP_SD) begin
          om[o].exp.sd_kept  = 1'b1;
          om[o].exp.sd_owner = rnf_idx_t'(a_resp == RESP_SD ? a : b);
        end
        om[o].exp.got_data = 1'b1;
        if (rank_of(a_resp) > rank_of(b_resp)) begin
          om[o].exp.data_src = rnf_idx_t'(a);
        end else if (rank_of(b_resp) > rank_of(a_resp)) begin
          om[o].exp.data_src = rnf_idx_t'(b);
        end else begin
          om[o].exp.data_src = rnf_idx_t'(first_done);
        end
        om[o].exp.data_resp = (int'(om[o].exp.data_src) == a) ? a_resp : b_resp;
        om[o].exp.data_pd   = om[o].exp.data_resp[2];
        close_manual(o, 0, what);
        orders++;
      end
    end
    $display("tb_snoop: %s, %0d orders", what, orders);
  endtask

  // A refused beat ahead of the legal answer of target 1 to SnpCleanInvalid,
  // its two beats in either order and at several gaps
  task automatic refused_then_legal(input int src, input dat_op_e opcode, input resp_t resp,
                                    input logic data_id, input string what);
    for (int gap = 2; gap <= 7; gap++) begin
      for (int order = 0; order < 2; order++) begin
        int o;
        open_manual(SNP_CLEAN_INVALID, 32'h0000_0002, 1'b0, 1, o);
        expect_errors++;
        direct_beat(cycle + 2, owner_t'(o), src, opcode, resp, data_id, 1'b1, 1'b0);
        direct_beat(cycle + 2 + gap, owner_t'(o), 1, DAT_SNP_RESP_DATA, RESP_I_PD, 1'(order), 1'b0,
                    1'b0);
        direct_beat(cycle + 5 + gap, owner_t'(o), 1, DAT_SNP_RESP_DATA, RESP_I_PD, !1'(order), 1'b0,
                    1'b1);
        om[o].exp.got_data  = 1'b1;
        om[o].exp.data_pd   = 1'b1;
        om[o].exp.data_resp = RESP_I_PD;
        om[o].exp.data_src  = rnf_idx_t'(1);
        close_manual(o, 1, what);
      end
    end
    $display("tb_snoop: %s, then the legal answer", what);
  endtask

  // Illegal answers, one per class of the table. Node 12 is asked for data, node 13 is not.
  typedef struct {
    snp_op_e op;
    bit asked;
    bit outside;
    bit data;
    resp_t resp;
    string what;
  } bad_case_t;

  bad_case_t bad_cases[] = '{
      '{SNP_CLEAN, 1, 0, 1, RESP_I_PD, "PassDirty data to SnpClean"},
      '{SNP_ONCE, 1, 0, 1, RESP_I, "data I to SnpOnce"},
      '{SNP_ONCE, 1, 0, 1, RESP_UD_PD, "PassDirty data to SnpOnce"},
      '{SNP_SHARED, 1, 0, 1, RESP_SC_PD, "data SC_PD to SnpShared"},
      '{SNP_NOT_SHARED_DIRTY, 1, 0, 1, RESP_UC, "data UC to SnpNotSharedDirty"},
      '{SNP_UNIQUE, 0, 0, 1, RESP_I_PD, "data to SnpUnique from a target not asked for it"},
      '{SNP_CLEAN, 0, 0, 1, RESP_SC, "data to SnpClean from a target not asked for it"},
      '{SNP_CLEAN_INVALID, 1, 0, 1, RESP_SC, "clean data to SnpCleanInvalid"},
      '{SNP_CLEAN_SHARED, 1, 0, 1, RESP_SD_PD, "data SD_PD to SnpCleanShared"},
      '{SNP_MAKE_INVALID, 1, 0, 1, RESP_I_PD, "data to SnpMakeInvalid"},
      '{SNP_SHARED, 1, 1, 1, RESP_SD, "data from outside the RN-F range"},
      '{SNP_CLEAN, 1, 0, 0, RESP_SC, "SnpResp SC to SnpClean from a target asked for data"},
      '{SNP_UNIQUE, 0, 0, 0, RESP_UC, "SnpResp UC to SnpUnique"},
      '{SNP_CLEAN_SHARED, 1, 0, 0, RESP_SD, "SnpResp SD to SnpCleanShared"},
      '{SNP_ONCE, 1, 0, 0, RESP_I_PD, "SnpResp with PassDirty"},
      '{SNP_MAKE_INVALID, 0, 0, 0, RESP_SC, "SnpResp SC to SnpMakeInvalid"}
  };

  // Illegal answers to a single target, node 12, including answers to forwarding snoops
  typedef struct {
    snp_op_e op;
    bit fwded;
    bit data;
    resp_t resp;
    resp_t fwd_state;
    string what;
  } fwd_bad_case_t;

  fwd_bad_case_t fwd_bad_cases[] = '{
      '{SNP_ONCE_FWD, 1, 0, RESP_I, RESP_I, "SnpRespFwded (I, I) to SnpOnceFwd"},
      '{SNP_ONCE_FWD, 1, 0, RESP_UC, RESP_SC, "SnpRespFwded (UC, SC) to SnpOnceFwd"},
      '{SNP_CLEAN_FWD, 1, 0, RESP_SC, RESP_UC, "SnpRespFwded (SC, UC) to SnpCleanFwd"},
      '{SNP_CLEAN_FWD, 1, 0, RESP_I, RESP_UD_PD, "SnpRespFwded (I, UD_PD) to SnpCleanFwd"},
      '{SNP_SHARED_FWD, 1, 0, RESP_SC, RESP_UC, "SnpRespFwded (SC, UC) to SnpSharedFwd"},
      '{SNP_NOT_SHARED_DIRTY_FWD, 1, 0, RESP_I_PD, RESP_SC, "SnpRespFwded with PassDirty"},
      '{SNP_UNIQUE_FWD, 1, 0, RESP_SC, RESP_UC, "SnpRespFwded (SC, UC) to SnpUniqueFwd"},
      '{SNP_UNIQUE_FWD, 1, 0, RESP_I, RESP_SC, "SnpRespFwded (I, SC) to SnpUniqueFwd"},
      '{SNP_ONCE_FWD, 0, 0, RESP_SC, RESP_I, "SnpResp SC to SnpOnceFwd"},
      '{SNP_UNIQUE_FWD, 0, 1, RESP_I_PD, RESP_I, "SnpRespData to SnpUniqueFwd"},
      '{SNP_SHARED, 1, 0, RESP_SC, RESP_SC, "SnpRespFwded to SnpShared"},
      '{SNP_UNIQUE, 1, 0, RESP_I, RESP_UC, "SnpRespFwded to SnpUnique"}
  };

  // Illegal answers to a stash snoop at node 12, and a data pull outside a stash
  typedef struct {
    snp_op_e op;
    rsp_op_e opcode;
    bit data;
    resp_t resp;
    bit pull;
    string what;
  } stash_bad_case_t;

  stash_bad_case_t stash_bad_cases[] = '{
      '{SNP_STASH_SHARED, RSP_SNP_RESP, 0, RESP_SC, 1, "data pull from a holder in SC"},
      '{SNP_STASH_UNIQUE, RSP_SNP_RESP, 0, RESP_UC, 1, "data pull from a holder in UC"},
      '{SNP_UNIQUE_STASH, RSP_SNP_RESP, 0, RESP_SD, 1, "data pull from a holder in SD"},
      '{SNP_STASH_SHARED, RSP_SNP_RESP, 0, RESP_I_PD, 0, "SnpResp with PassDirty to a stash snoop"},
      '{SNP_STASH_UNIQUE, RSP_SNP_RESP, 0, RESP_UD_PD, 0, "SnpResp UD_PD to a stash snoop"},
      '{SNP_UNIQUE_STASH, RSP_SNP_RESP_FWDED, 0, RESP_I, 0, "SnpRespFwded to a stash snoop"},
      '{SNP_STASH_SHARED, RSP_SNP_RESP, 1, RESP_I_PD, 0, "SnpRespData to a stash snoop"},
      '{SNP_STASH_UNIQUE, RSP_SNP_RESP, 1, RESP_SC, 0, "SnpRespData SC to a stash snoop"},
      '{SNP_UNIQUE, RSP_SNP_RESP, 0, RESP_I, 1, "data pull in a SnpResp to SnpUnique"},
      '{SNP_CLEAN_SHARED, RSP_SNP_RESP, 0, RESP_I, 1, "data pull in a SnpResp to SnpCleanShared"}
  };

  // Partial data answers to nodes 12 (asked for data) and 13 (not asked).
  // Without UDP every one is illegal, with UDP only those outside its table.
  typedef struct {
    snp_op_e op;
    bit asked;
    resp_t resp;
    string what;
  } ptl_case_t;

  ptl_case_t ptl_cases[] = '{
      '{SNP_UNIQUE, 1, RESP_I_PD, "SnpRespDataPtl I_PD to SnpUnique"},
      '{SNP_ONCE, 1, RESP_UC, "SnpRespDataPtl UC to SnpOnce"},
      '{SNP_CLEAN_INVALID, 0, RESP_I_PD, "SnpRespDataPtl I_PD to SnpCleanInvalid"},
      '{SNP_SHARED, 1, RESP_SC, "SnpRespDataPtl SC to SnpShared"},
      '{SNP_ONCE, 1, RESP_I_PD, "SnpRespDataPtl I_PD to SnpOnce"},
      '{SNP_UNIQUE, 1, RESP_UC, "SnpRespDataPtl UC to SnpUnique"},
      '{SNP_CLEAN, 0, RESP_I_PD, "SnpRespDataPtl to SnpClean from a target not asked for it"},
      '{SNP_CLEAN_SHARED, 1, RESP_SC_PD, "SnpRespDataPtl SC_PD to SnpCleanShared"},
      '{SNP_MAKE_INVALID, 1, RESP_I_PD, "SnpRespDataPtl to SnpMakeInvalid"},
      '{SNP_ONCE_FWD, 1, RESP_UC, "SnpRespDataPtl UC to SnpOnceFwd"},
      '{SNP_CLEAN_FWD, 1, RESP_UC, "SnpRespDataPtl UC to SnpCleanFwd"},
      '{SNP_UNIQUE_FWD, 1, RESP_SC, "SnpRespDataPtl SC to SnpUniqueFwd"}
  };

  // Test sequence
  initial begin
    cfg = '0;
    cfg.rnf_base = RNF_BASE;
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    random_on = 1'b0;
    ready_pct = 100;
    noise_pct = 0;
    expect_errors = 0;
    seen_errors = 0;
    commands_done = 0;
    flits_seen = 0;
    multi_pct = 0;
    multi_done = 0;
    force_op = SNP_NOP;
    force_ret_rn = -1;
    force_ret_all = 1'b0;
    answer_delay = 0;
    fwd_pct = 0;
    fwd_done = 0;
    fwd_none_done = 0;
    ptl_done = 0;
    fwd_ptl_done = 0;
    stash_pct = 0;
    stash_done = 0;
    pull_done = 0;
    abort_valid = 1'b0;
    abort_owner = '0;
    offering[PIPE] = 1'b0;
    offering[VB] = 1'b0;
    pipe_valid = 1'b0;
    pipe_cmd = '0;
    vb_valid = 1'b0;
    vb_cmd = '0;
    txsnp_ready = 1'b1;
    rsp_valid = 1'b0;
    rsp = '0;
    dat_evt_valid = 1'b0;
    dat_evt = '0;
    dat_evt_stray = 1'b0;
    manual_answers = 1'b0;
    foreach (om[o]) begin
      clear_owner(o);
      om[o].release_at = 0;
      arrival_odd[o]   = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Broadcast to all 32 nodes: first flit one cycle after the take, then one per cycle
    $display("tb_snoop: broadcast latency and rate");
    begin
      int o;
      o = new_command(PIPE, '1, 1);
      drain(500);
      checks++;
      if (om[o].first_flit != om[o].take_cycle + 1 || om[o].last_flit != om[o].take_cycle + 32) begin
        fail($sformatf(
             "broadcast took %0d..%0d, flits at %0d..%0d",
             om[o].take_cycle,
             om[o].take_cycle,
             om[o].first_flit,
             om[o].last_flit
             ));
      end
    end

    // Victim port alone, then both ports at once
    $display("tb_snoop: victim port and both ports together");
    void'(new_command(VB, 32'h0000_8421, 0));
    void'(new_command(PIPE, 32'h8000_0001, 1));
    void'(new_command(VB, 32'hffff_0000, 0));
    void'(new_command(PIPE, 32'h0000_0010, 0));
    drain(1000);

    // Random traffic with every owner, backpressure and unrelated events
    $display("tb_snoop: random traffic, %0d cycles", RANDOM_CYCLES);
    random_on = 1'b1;
    noise_pct = 20;
    multi_pct = 30;
    fwd_pct   = 25;
    stash_pct = 10;
    for (int phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: ready_pct = 100;
        1: ready_pct = 70;
        2: ready_pct = 25;
        default: ready_pct = 90;
      endcase
      repeat (RANDOM_CYCLES / 8) @(posedge clk);
      $display("tb_snoop: cycle %0d, %0d commands done, %0d flits, %0d owners busy", cycle,
               commands_done, flits_seen, busy_owners());
    end
    random_on = 1'b0;
    ready_pct = 100;
    drain(5000);
    noise_pct = 0;
    fwd_pct   = 0;
    stash_pct = 0;
    checks++;
    if (stash_done == 0 || pull_done == 0 || pull_done == stash_done) begin
      fail("stash snoops not answered both ways");
    end
    $display("tb_snoop: %0d stash snoops, %0d answered with a data pull", stash_done, pull_done);
    checks++;
    if (multi_done == 0) fail("no gather had several data senders");
    $display("tb_snoop: %0d gathers had several data senders", multi_done);
    checks++;
    if (fwd_done == 0 || fwd_none_done == 0) fail("forwarding snoops not answered both ways");
    $display("tb_snoop: %0d forwarding snoops forwarded, %0d not forwarded", fwd_done,
             fwd_none_done);
    checks++;
    if (UDP && ptl_done == 0) fail("no gather returned partial data");
    if (!UDP && ptl_done != 0) fail("partial data taken without UDP");
    $display("tb_snoop: %0d gathers returned partial data", ptl_done);
    checks++;
    if (UDP && fwd_ptl_done == 0) fail("no forwarding snoop answered with partial data");
    $display("tb_snoop: %0d forwarding snoops answered with partial data", fwd_ptl_done);

    // Every owner must have been used
    begin
      int unused_owners;
      unused_owners = 0;
      foreach (om[o]) if (!om[o].taken) unused_owners++;
      checks++;
      if (unused_owners != 0) fail($sformatf("%0d owners never used", unused_owners));
    end

    // Reset in mid-traffic, then a command in the first cycle after it
    $display("tb_snoop: reset under traffic");
    random_on = 1'b1;
    noise_pct = 20;
    ready_pct = 60;
    repeat (400) @(posedge clk);
    random_on = 1'b0;
    rst_n <= 1'b0;
    @(negedge clk);
    clear_model();
    repeat (3) @(posedge clk);
    @(negedge clk);
    checks++;
    if (!idle || pipe_ready || vb_ready) fail("snoop engine busy or ready in reset");
    ready_pct = 100;
    begin
      int o;
      int v;
      o = new_command(PIPE, 32'h0001_0006, 1);
      v = new_command(VB, 32'h0000_0100, 0);
      @(posedge clk);
      rst_n <= 1'b1;
      drain(500);
      checks++;
      if (om[o].take_cycle != om[v].take_cycle || om[o].first_flit > om[o].take_cycle + 2 ||
          om[v].first_flit > om[v].take_cycle + 2) begin
        fail("commands after reset were not served at once");
      end
    end
    noise_pct = 0;

    // Protocol errors are logged and dropped
    $display("tb_snoop: protocol errors");
    inject_rsp(owner_t'(5), RNF_BASE + 7'd3, RESP_I);
    expect_error("a response with no open gather");
    inject_rsp(owner_t'(5), RNF_BASE + 7'd40, RESP_I);
    expect_error("a response from outside the RN-F range");
    dat_list.push_back('{ready_at: cycle, gap: 0, beats: 1, first: 1'b0, stray: 1'b1,
                       owner: owner_t'(70), src: 2, resp: RESP_I_PD, err0: RESP_ERR_OK,
                       err1: RESP_ERR_OK, sunk: 1'b0, ptl: 1'b0});
    expect_error("snoop data with no open gather");

    // Log every error when RSP and DAT errors meet, four stray responses and
    // two stray lines of snoop data at once
    begin
      int prior;
      int start;
      prior = seen_errors;
      for (int k = 0; k < 4; k++) inject_rsp(owner_t'(5), RNF_BASE + 7'd3, RESP_I);
      for (int k = 0; k < 2; k++) begin
        dat_list.push_back('{ready_at: cycle, gap: 0, beats: 0, first: 1'b0, stray: 1'b1,
                           owner: owner_t'(70), src: 2, resp: RESP_I_PD, err0: RESP_ERR_OK,
                           err1: RESP_ERR_OK, sunk: 1'b0, ptl: 1'b0});
      end
      expect_errors += 8;
      start = cycle;
      while (seen_errors < prior + 8 && cycle - start < 60) @(posedge clk);
      repeat (4) @(posedge clk);
      checks++;
      if (seen_errors != prior + 8) begin
        fail($sformatf(
             "%0d of 8 protocol errors logged when RSP and DAT errors meet", seen_errors - prior));
      end else begin
        $display("tb_snoop: 8 protocol errors logged when RSP and DAT errors meet");
      end
    end
    begin
      int o;
      o = new_command(PIPE, 32'h0000_0008, 0);
      while (!om[o].taken) @(posedge clk);
      inject_rsp(owner_t'(o), RNF_BASE + 7'd9, RESP_I);
      expect_error("a response from a node that was not a target");
      drain(500);
      checks++;
      if (om[o].busy) fail("gather did not finish after a stray response");
    end

    // Illegal answers from a target are logged and dropped, and the gather
    // waits for that target's legal answer
    $display("tb_snoop: illegal answers");
    multi_pct = 0;
    answer_delay = 80;
    foreach (bad_cases[c]) begin
      int o;
      int src;
      force_op = bad_cases[c].op;
      force_ret_rn = 12;
      o = new_command(PIPE, 32'h0000_3000, 1);
      force_op = SNP_NOP;
      force_ret_rn = -1;
      while (!om[o].taken || om[o].last_flit <= om[o].take_cycle) @(posedge clk);
      src = bad_cases[c].outside ? 40 : bad_cases[c].asked ? 12 : 13;
      checks++;
      if (!bad_cases[c].outside && is_legal(
              bad_cases[c].op, asked_for_data(om[o].cmd, src), bad_cases[c].data, bad_cases[c].resp
          )) begin
        fail($sformatf("case %0d is legal", c));
      end
      if (bad_cases[c].data) begin
        dat_list.push_back('{ready_at: cycle, gap: 0, beats: 0, first: 1'b0, stray: 1'b1,
                           owner: owner_t'(o), src: src, resp: bad_cases[c].resp,
                           err0: RESP_ERR_OK, err1: RESP_ERR_OK, sunk: 1'b0, ptl: 1'b0});
      end else begin
        inject_rsp(owner_t'(o), RNF_BASE + node_id_t'(src), bad_cases[c].resp);
      end
      expect_n_errors(bad_cases[c].data ? 2 : 1, bad_cases[c].what);
      checks++;
      if (!om[o].busy || om[o].left != 2)
        fail($sformatf("gather changed by %s", bad_cases[c].what));
      drain(500);
      checks++;
      if (om[o].busy) fail($sformatf("gather did not finish after %s", bad_cases[c].what));
    end

    // Illegal answers to one target, and to forwarding snoops
    foreach (fwd_bad_cases[c]) begin
      int o;
      force_op = fwd_bad_cases[c].op;
      force_ret_rn = 12;
      o = new_command(PIPE, 32'h0000_1000, 1);
      force_op = SNP_NOP;
      force_ret_rn = -1;
      while (!om[o].taken || om[o].last_flit <= om[o].take_cycle) @(posedge clk);
      checks++;
      if (fwd_bad_cases[c].fwded && fwded_is_legal(
              fwd_bad_cases[c].op, fwd_bad_cases[c].resp, fwd_bad_cases[c].fwd_state
          )) begin
        fail($sformatf("forwarding case %0d is legal", c));
      end
      if (fwd_bad_cases[c].data) begin
        dat_list.push_back('{ready_at: cycle, gap: 0, beats: 0, first: 1'b0, stray: 1'b1,
                           owner: owner_t'(o), src: 12, resp: fwd_bad_cases[c].resp,
                           err0: RESP_ERR_OK, err1: RESP_ERR_OK, sunk: 1'b0, ptl: 1'b0});
      end else begin
        rsp_flit_t r;
        r = '0;
        r.tgt_id = NODE_ID;
        r.src_id = RNF_BASE + node_id_t'(12);
        r.txn_id = txn_id_t'(o);
        r.opcode = fwd_bad_cases[c].fwded ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
        r.resp = fwd_bad_cases[c].resp;
        r.fwd_state = fwd_bad_cases[c].fwd_state;
        rsp_list.push_back('{ready_at: cycle, stray: 1'b1, flit: r});
      end
      expect_n_errors(fwd_bad_cases[c].data ? 2 : 1, fwd_bad_cases[c].what);
      checks++;
      if (!om[o].busy || om[o].left != 1)
        fail($sformatf("gather changed by %s", fwd_bad_cases[c].what));
      drain(500);
      checks++;
      if (om[o].busy) fail($sformatf("gather did not finish after %s", fwd_bad_cases[c].what));
    end

    // Illegal answers to stash snoops, and data pulls outside them
    foreach (stash_bad_cases[c]) begin
      int o;
      force_op = stash_bad_cases[c].op;
      force_ret_rn = 12;
      o = new_command(PIPE, 32'h0000_1000, is_stash(stash_bad_cases[c].op) ? 0 : 1);
      force_op = SNP_NOP;
      force_ret_rn = -1;
      while (!om[o].taken || om[o].last_flit <= om[o].take_cycle) @(posedge clk);
      if (stash_bad_cases[c].data) begin
        dat_list.push_back('{ready_at: cycle, gap: 0, beats: 0, first: 1'b0, stray: 1'b1,
                           owner: owner_t'(o), src: 12, resp: stash_bad_cases[c].resp,
                           err0: RESP_ERR_OK, err1: RESP_ERR_OK, sunk: 1'b0, ptl: 1'b0});
      end else begin
        rsp_flit_t r;
        r = '0;
        r.tgt_id = NODE_ID;
        r.src_id = RNF_BASE + node_id_t'(12);
        r.txn_id = txn_id_t'(o);
        r.opcode = stash_bad_cases[c].opcode;
        r.resp = stash_bad_cases[c].resp;
        r.data_pull = stash_bad_cases[c].pull;
        rsp_list.push_back('{ready_at: cycle, stray: 1'b1, flit: r});
      end
      expect_n_errors(stash_bad_cases[c].data ? 2 : 1, stash_bad_cases[c].what);
      checks++;
      if (!om[o].busy || om[o].left != 1)
        fail($sformatf("gather changed by %s", stash_bad_cases[c].what));
      drain(500);
      checks++;
      if (om[o].busy) fail($sformatf("gather did not finish after %s", stash_bad_cases[c].what));
    end

    // Partial data outside the table of the build
    foreach (ptl_cases[c]) begin
      int o;
      if (ptl_is_legal(ptl_cases[c].op, ptl_cases[c].asked, ptl_cases[c].resp)) continue;
      force_op = ptl_cases[c].op;
      force_ret_rn = 12;
      // A forwarding snoop goes to node 12 alone
      o = new_command(PIPE, is_fwd(ptl_cases[c].op) ? 32'h0000_1000 : 32'h0000_3000, 1);
      force_op = SNP_NOP;
      force_ret_rn = -1;
      while (!om[o].taken || om[o].last_flit <= om[o].take_cycle) @(posedge clk);
      dat_list.push_back('{ready_at: cycle, gap: 0, beats: 0, first: 1'b0, stray: 1'b1,
                         owner: owner_t'(o), src: ptl_cases[c].asked ? 12 : 13,
                         resp: ptl_cases[c].resp, err0: RESP_ERR_OK, err1: RESP_ERR_OK,
                         sunk: 1'b0, ptl: 1'b1});
      expect_n_errors(2, ptl_cases[c].what);
      checks++;
      if (!om[o].busy || om[o].left != (is_fwd(ptl_cases[c].op) ? 1 : 2))
        fail($sformatf("gather changed by %s", ptl_cases[c].what));
      drain(500);
      checks++;
      if (om[o].busy) fail($sformatf("gather did not finish after %s", ptl_cases[c].what));
    end
    answer_delay = 0;

    // SnpShared to four holders, all asked for data: the one that passes dirty
    // data is named as the source, and the one that keeps SD as the SD owner
    $display("tb_snoop: data from several holders");
    begin
      int o;
      force_op = SNP_SHARED;
      force_ret_all = 1'b1;
      o = new_command(PIPE, 32'h0000_0f00, 1);
      force_op = SNP_NOP;
      force_ret_all = 1'b0;
      om[o].data_rn = 10;
      om[o].ptl_pick = 1'b0;
      for (int k = 0; k < NUM_RNF; k++) om[o].data_of[k] = k inside {8, 9, 10, 11};
      om[o].resp_of[8]  = RESP_SC;
      om[o].resp_of[9]  = RESP_SD;
      om[o].resp_of[10] = RESP_I_PD;
      om[o].resp_of[11] = RESP_I;
      for (int k = 8; k < 12; k++) om[o].err_of[k] = RESP_ERR_OK;
      om[o].err1 = RESP_ERR_OK;
      om[o].exp = '0;
      om[o].exp.kept = 32'h0000_0300;
      om[o].exp.sd_kept = 1'b1;
      om[o].exp.sd_owner = rnf_idx_t'(9);
      om[o].exp.got_data = 1'b1;
      om[o].exp.data_pd = 1'b1;
      om[o].exp.data_resp = RESP_I_PD;
      om[o].exp.data_src = rnf_idx_t'(10);
      om[o].exp.resp_err = RESP_ERR_OK;
      drain(500);
      checks++;
      if (om[o].busy) fail("several-holder gather did not finish");
    end

    // Two senders of snoop data whose beats interleave are each credited with
    // their own state
    $display("tb_snoop: interleaved data of two senders");
    interleave_cases(SNP_CLEAN, 8, RESP_SD, 5, RESP_I, "SnpClean answered SD and I");
    interleave_cases(SNP_CLEAN, 3, RESP_SC, 2, RESP_I, "SnpClean answered SC and I");
    interleave_cases(SNP_ONCE, 2, RESP_SC, 3, RESP_SC, "SnpOnce answered SC twice");

    // A refused beat shifts no pairing, and the gather ends on the second
    // legal beat
    $display("tb_snoop: refused beats ahead of a legal answer");
    refused_then_legal(1, DAT_SNP_RESP_DATA_PTL, RESP_SC, 1'b1, "SnpRespDataPtl SC");
    refused_then_legal(1, DAT_SNP_RESP_DATA, RESP_SC, 1'b0, "SnpRespData SC");
    refused_then_legal(1, DAT_SNP_RESP_DATA_FWDED, RESP_I_PD, 1'b1, "SnpRespDataFwded");
    refused_then_legal(40, DAT_SNP_RESP_DATA, RESP_I_PD, 1'b0, "well-formed data from an I/O node");
    refused_then_legal(20, DAT_SNP_RESP_DATA, RESP_I_PD, 1'b1,
                       "well-formed data from an RN-F not snooped");

    // Data from a target that has already answered is refused
    begin
      int o;
      rsp_item_t r;
      open_manual(SNP_CLEAN, 32'h0000_0018, 1'b1, 3, o);
      r.ready_at = cycle;
      r.stray = 1'b0;
      r.flit = '0;
      r.flit.tgt_id = NODE_ID;
      r.flit.src_id = RNF_BASE + 7'd4;
      r.flit.txn_id = txn_id_t'(o);
      r.flit.opcode = RSP_SNP_RESP;
      r.flit.resp = RESP_I;
      rsp_list.push_back(r);
      while (om[o].left != 1) @(posedge clk);
      expect_errors += 2;
      direct_beat(cycle + 2, owner_t'(o), 4, DAT_SNP_RESP_DATA, RESP_SC, 1'b0, 1'b1, 1'b0);
      direct_beat(cycle + 3, owner_t'(o), 4, DAT_SNP_RESP_DATA, RESP_SC, 1'b1, 1'b1, 1'b0);
      direct_beat(cycle + 6, owner_t'(o), 3, DAT_SNP_RESP_DATA, RESP_SC, 1'b1, 1'b0, 1'b0);
      direct_beat(cycle + 7, owner_t'(o), 3, DAT_SNP_RESP_DATA, RESP_SC, 1'b0, 1'b0, 1'b1);
      om[o].exp.kept[3]   = 1'b1;
      om[o].exp.got_data  = 1'b1;
      om[o].exp.data_resp = RESP_SC;
      om[o].exp.data_src  = rnf_idx_t'(3);
      close_manual(o, 2, "data from a target that had answered");
      $display("tb_snoop: data from a target that had answered is refused");
    end

    // An aborted gather ends without a result, and its late answers are logged
    // and dropped
    $display("tb_snoop: aborted victim gather");
    begin
      int v;
      int prior;
      bit got_done;
      multi_pct = 0;
      v = new_command(VB, 32'h0000_0030, 0);
      while (!om[v].taken) @(posedge clk);
      repeat (2) @(posedge clk);
      rsp_list.delete();
      dat_list.delete();
      @(negedge clk);
      abort_valid = 1'b1;
      abort_owner = owner_t'(v);
      @(negedge clk);
      abort_valid = 1'b0;
      om[v].busy  = 1'b0;
      inject_rsp(owner_t'(v), RNF_BASE + 7'd4, RESP_I);
      expect_error("a response to an aborted gather");
      prior = seen_errors;
      dat_list.push_back('{ready_at: cycle, gap: 0, beats: 1, first: 1'b0, stray: 1'b1,
                         owner: owner_t'(v), src: 5, resp: RESP_I_PD, err0: RESP_ERR_OK,
                         err1: RESP_ERR_OK, sunk: 1'b1, ptl: 1'b0});
      expect_error("snoop data to an aborted gather");
      repeat (20) @(posedge clk);
      checks++;
      if (!idle) fail("snoop engine not idle after an aborted gather");

      // The same owner serves a new command once the record is gone
      om[v].release_at = 0;
      clear_owner(v);
      got_done = 1'b0;
      void'(new_command(VB, 32'h0000_0003, 0));
      drain(500);
    end

    // Idle at the end
    repeat (10) @(posedge clk);
    checks++;
    if (!idle) fail("snoop engine not idle at the end");
    if (exp_q[PIPE].size() != 0 || exp_q[VB].size() != 0) fail("flits never sent");
    if (rsp_list.size() != 0 || dat_list.size() != 0) fail("answers never delivered");

    $display("tb_snoop: %0d commands, %0d flits, %0d checks, %0d errors", commands_done,
             flits_seen, checks, errors);
    if (errors != 0) $fatal(1, "tb_snoop: failed");
    $display("tb_snoop: passed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #5ms;
    $fatal(1, "tb_snoop: timed out");
  end

endmodule
