// DVM unit testbench

module tb_dvm;

  import ehn_pkg::*;

  localparam int RANDOM_CYCLES = 30000;
  localparam int TICK = 256;
  localparam int DRAIN_LIMIT = 4000;
  localparam node_id_t NODE_ID = 7'h7e;
  localparam node_id_t RNF_BASE = 7'h10;
  localparam node_id_t RNI_BASE = 7'h50;
  localparam logic [11:0] LIMIT_OFF = 12'h000;
  localparam int HELD = 1000000;
  localparam int ERROR_LIMIT = 50;

  typedef logic [NUM_RN-1:0] rn_vec_t;

  // One DVM operation as the specification describes it
  typedef struct {
    int seq;
    int cycle;
    txn_id_t id;
    node_id_t src;
    txn_id_t txn;
    rn_idx_t rn;
    logic [QOS_W-1:0] qos;
    logic [DVM_PART_W-1:0] part1;
    logic [DVM_PART_W-1:0] part2;
    rn_vec_t targets;
    int beat_delay;
    bit poison_plan;
    bit dbid_seen;
    bit beat_in;
    bit poisoned;
    bit comp_seen;
    bit bad;
    bit expired;
    rn_vec_t got;
    rn_vec_t answered;
    rn_vec_t late;
    bit late_beat;
    int flits;
    int first_valid;
    int beat_cycle;
    int last_flit;
  } op_t;

  // A planned operation of a directed case
  typedef struct {
    int at;
    rn_idx_t rn;
    logic [2:0] kind;
    bit poison;
    int beat_delay;
  } plan_t;

  typedef struct {
    int due;
    rsp_flit_t flit;
  } rsp_item_t;

  typedef struct {
    int due;
    dat_flit_t flit;
  } dat_item_t;

  // DUT ports
  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic alloc_valid;
  dvm_alloc_t alloc;
  logic slot_freed;
  logic rsp_out_valid;
  ingress_rsp_t rsp_out;
  logic rsp_out_ready;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic dat_valid;
  dat_flit_t dat;
  logic snp_valid;
  snp_flit_t snp;
  logic snp_ready;
  logic txsnp_valid;
  snp_flit_t txsnp;
  logic txsnp_ready;
  logic err_valid;
  err_rpt_t err;
  logic idle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ehn_dvm u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_node_id    (NODE_ID),
      .i_cfg        (cfg),
      .i_alloc_valid(alloc_valid),
      .i_alloc      (alloc),
      .o_slot_freed (slot_freed),
      .o_rsp_valid  (rsp_out_valid),
      .o_rsp        (rsp_out),
      .i_rsp_ready  (rsp_out_ready),
      .i_rsp_valid  (rsp_valid),
      .i_rsp        (rsp),
      .i_dat_valid  (dat_valid),
      .i_dat        (dat),
      .i_snp_valid  (snp_valid),
      .i_snp        (snp),
      .o_snp_ready  (snp_ready),
      .o_txsnp_valid(txsnp_valid),
      .o_txsnp      (txsnp),
      .i_txsnp_ready(txsnp_ready),
      .o_err_valid  (err_valid),
      .o_err        (err),
      .o_idle       (idle)
  );

  // Model and traffic state
  op_t ops[$];
  plan_t plans[$];
  rsp_item_t answers[$];
  dat_item_t beats[$];
  snp_flit_t coherent[$];
  err_rpt_t expected_rpts[$];
  err_rpt_t seen_rpts[$];

  // Notes of expired uses by slot ID, and answers held back by a directed case,
  // keyed by operation and target
  rn_vec_t note_rsp[DVM_IDS];
  rn_vec_t note_dat[DVM_IDS];
  bit hold_answer[int];
  rsp_flit_t held_answer[int];
  int cycle;
  int seq;
  int free_slots;
  int errors;
  int phase_errors_at;
  string phase_name;

  // Knobs of the running phase, in percent
  int alloc_pct;
  int sync_pct;
  int reserved_pct;
  int poison_pct;
  int bad_pct;
  int stray_rsp_pct;
  int stray_dat_pct;
  int coherent_pct;
  int rsp_ready_pct;
  int snp_ready_pct;
  int answer_min;
  int answer_max;
  rn_vec_t silent;
  rn_vec_t slow;
  bit random_allocs;

  // Counters
  int n_ops;
  int n_comp;
  int n_flits;
  int n_coherent;
  int n_stray;
  int n_bad;
  int n_expired;
  int n_sync;
  int coherent_behind;
  bit coherent_taken;

  // Check helpers
  task automatic fail(input string text);
    errors++;
    $error("tb_dvm: [%s] cycle %0d: %s", phase_name, cycle, text);
    if (errors >= ERROR_LIMIT) begin
      $error("tb_dvm: FAIL, stopped after %0d errors", errors);
      $finish;
    end
  endtask

  function automatic node_id_t node_of(input int index);
    if (index < NUM_RNF) begin
      return RNF_BASE + NODE_ID_W'(index);
    end
    return RNI_BASE + NODE_ID_W'(index - NUM_RNF);
  endfunction

  // Target index of a node, or -1
  function automatic int index_of(input node_id_t node);
    node_id_t rnf_offset;
    node_id_t rni_offset;
    rnf_offset = node - RNF_BASE;
    rni_offset = node - RNI_BASE;
    if (int'(rnf_offset) < NUM_RNF) begin
      return int'(rnf_offset);
    end
    if (int'(rni_offset) < NUM_RNI) begin
      return NUM_RNF + int'(rni_offset);
    end
    return -1;
  endfunction

  function automatic int count_of(input rn_vec_t mask);
    int n;
    n = 0;
    for (int i = 0; i < NUM_RN; i++) begin
      n += int'(mask[i]);
    end
    return n;
  endfunction

  // The n-th target in broadcast order
  function automatic int nth_target(input rn_vec_t mask, input int n);
    int k;
    k = 0;
    for (int i = 0; i < NUM_RN; i++) begin
      if (mask[i]) begin
        if (k == n) begin
          return i;
        end
        k++;
      end
    end
    return -1;
  endfunction

  function automatic logic [2:0] kind_of(input op_t op);
    return op.part1[2:0];
  endfunction

  function automatic bit is_reserved(input op_t op);
    return kind_of(op) > 3'd4;
  endfunction

  // Slot ID of the n-th operation after reset: slots in ring order, and the
  // generation bit is 0 at each slot's first use
  function automatic txn_id_t id_of(input int n);
    return TXN_DVM_BASE + TXN_ID_W'(4 * ((n / DVM_SLOTS) % 2) + (n % DVM_SLOTS));
  endfunction

  function automatic int find_op(input txn_id_t id);
    foreach (ops[i]) begin
      if (ops[i].id == id) begin
        return i;
      end
    end
    return -1;
  endfunction

  // The watchdog may have expired the operation by now
  function automatic bit may_expire(input op_t op);
    return cfg.wdog_limit != '0 && cycle >= op.cycle + (int'(cfg.wdog_limit) - 1) * TICK;
  endfunction

  function automatic bit casts(input op_t op);
    return op.beat_in && !is_reserved(op) && !op.poisoned && op.targets != '0;
  endfunction

  function automatic bit cast_done(input op_t op);
    return op.flits == 2 * count_of(op.targets);
  endfunction

  function automatic bit finished(input op_t op);
    if (op.comp_seen || (op.beat_in && !casts(op))) begin
      return 1'b1;
    end
    return casts(op) && cast_done(op) && op.answered == op.targets;
  endfunction

  function automatic err_rpt_t record(input logic [3:0] cause, input addr_t addr,
                                      input logic [3:0] opcode, input node_id_t node,
                                      input txn_id_t id, input logic [7:0] low);
    err_rpt_t r;
    r.sev  = ERR_SEV_UNCORR;
    r.addr = addr;
    r.info = {cause, opcode, 1'b0, node, id, low};
    return r;
  endfunction

  // Allocate one operation, as ingress does with a counted free slot
  task automatic allocate(input rn_idx_t rn, input logic [2:0] kind, input bit poison,
                          input int beat_delay);
    op_t op;
    op = '{default: 0};
    op.seq = seq;
    op.cycle = cycle;
    op.id = id_of(seq);
    op.rn = rn;
    op.src = node_of(int'(rn));
    op.txn = TXN_ID_W'($urandom);
    op.qos = QOS_W'($urandom);
    op.part1 = {DVM_PART_W'({$urandom, $urandom}) & ~DVM_PART_W'(7)} | DVM_PART_W'(kind);
    op.targets = {cfg.dvm_rnd_mask, cfg.dvm_rnf_mask} & ~(rn_vec_t'(1) << rn);
    op.beat_delay = beat_delay;
    op.poison_plan = poison;
    op.first_valid = -1;
    op.beat_cycle = -1;
    ops.push_back(op);
    alloc_valid = 1'b1;
    alloc = '0;
    alloc.src_id = op.src;
    alloc.txn_id = op.txn;
    alloc.rn = rn;
    alloc.is_rnf = int'(rn) < NUM_RNF;
    alloc.qos = op.qos;
    alloc.part1 = op.part1;
    free_slots--;
    seq++;
    n_ops++;
    if (kind == 3'd4) begin
      n_sync++;
    end
  endtask

  // A requester that may send DVMOps: any caching requester, or an RN-D
  function automatic rn_idx_t pick_requester();
    int j;
    if ($urandom_range(3) != 0 || cfg.dvm_rnd_mask == '0) begin
      return RN_IDX_W'($urandom_range(NUM_RNF - 1));
    end
    do begin
      j = $urandom_range(NUM_RNI - 1);
    end while (!cfg.dvm_rnd_mask[j]);
    return RN_IDX_W'(NUM_RNF + j);
  endfunction

  // A requester sends a Sync only once its earlier DVMOps have their DBIDResp
  function automatic bit sync_allowed(input rn_idx_t rn);
    foreach (ops[i]) begin
      if (ops[i].rn == rn && !ops[i].dbid_seen) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [2:0] pick_kind(input rn_idx_t rn);
    int roll;
    roll = $urandom_range(99);
    if (roll < reserved_pct) begin
      return 3'($urandom_range(7, 5));
    end
    if (roll < reserved_pct + sync_pct && sync_allowed(rn)) begin
      return 3'd4;
    end
    return 3'($urandom_range(3));
  endfunction

  // Classify an answer at the port and update the model
  task automatic send_answer(input rsp_flit_t flit);
    int i;
    int t;
    bit good;
    i = find_op(flit.txn_id);
    t = index_of(flit.src_id);
    rsp_valid = 1'b1;
    rsp = flit;
    good = flit.opcode == RSP_SNP_RESP && flit.resp == RESP_I && flit.resp_err == RESP_ERR_OK;

    // The first answer from a noted target is the late one, whatever use it meets
    if (t >= 0 && note_rsp[flit.txn_id[DVM_ID_W-1:0]][t]) begin
      note_rsp[flit.txn_id[DVM_ID_W-1:0]][t] = 1'b0;
      n_stray++;
      expected_rpts.push_back(
          record(4'd2, '0, flit.opcode, flit.src_id, flit.txn_id, {3'b0, flit.resp_err, flit.resp}
          ));
      return;
    end
    if (i >= 0 && t >= 0 && !ops[i].comp_seen && !ops[i].expired && ops[i].got[t] &&
        !ops[i].answered[t] && !may_expire(
            ops[i]
        )) begin
      ops[i].answered[t] = 1'b1;
      if (!good) begin
        ops[i].bad = 1'b1;
        n_bad++;
        expected_rpts.push_back(
            record(4'd4, '0, flit.opcode, flit.src_id, flit.txn_id, {3'b0, flit.resp_err, flit.resp}
            ));
      end
    end else begin
      if (i >= 0 && t >= 0 && (ops[i].expired || may_expire(ops[i]))) begin
        ops[i].late[t] = 1'b1;
      end
      n_stray++;
      expected_rpts.push_back(
          record(4'd2, '0, flit.opcode, flit.src_id, flit.txn_id, {3'b0, flit.resp_err, flit.resp}
          ));
    end
  endtask

  // Classify a data beat at the port and update the model
  task automatic send_beat(input dat_flit_t flit);
    int i;
    int r;
    i = find_op(flit.txn_id);
    r = index_of(flit.src_id);
    dat_valid = 1'b1;
    dat = flit;

    // The first beat from a noted requester is the late one
    if (r >= 0 && note_dat[flit.txn_id[DVM_ID_W-1:0]][r]) begin
      note_dat[flit.txn_id[DVM_ID_W-1:0]][r] = 1'b0;
      n_stray++;
      expected_rpts.push_back(record(4'd3, '0, flit.opcode, flit.src_id, flit.txn_id, 8'b0));
      return;
    end
    if (i >= 0 && !ops[i].beat_in && !ops[i].expired && !may_expire(
            ops[i]
        ) && flit.src_id == ops[i].src) begin
      ops[i].beat_in = 1'b1;
      ops[i].beat_cycle = cycle;
      ops[i].part2 = flit.data[DVM_PART_W-1:0];
      ops[i].poisoned = flit.poison[0];
      if (is_reserved(ops[i])) begin
        expected_rpts.push_back(
            record(4'd6, {ops[i].part1, 4'b0}, 4'b0, '0, ops[i].id, {1'b0, ops[i].src}));
      end else if (flit.poison[0]) begin
        expected_rpts.push_back(
            record(4'd5, {ops[i].part1, 4'b0}, 4'b0, '0, ops[i].id, {1'b0, ops[i].src}));
      end
    end else begin
      if (i >= 0 && flit.src_id == ops[i].src && !ops[i].beat_in && (ops[i].expired || may_expire(
              ops[i]
          ))) begin
        ops[i].late_beat = 1'b1;
      end
      n_stray++;
      expected_rpts.push_back(record(4'd3, '0, flit.opcode, flit.src_id, flit.txn_id, 8'b0));
    end
  endtask

  function automatic dat_flit_t beat_of(input op_t op, input bit poison);
    dat_flit_t flit;
    flit = '0;
    flit.txn_id = op.id;
    flit.src_id = op.src;
    flit.tgt_id = NODE_ID;
    flit.opcode = DAT_NON_COPY_BACK_WR_DATA;
    flit.data = {8{$urandom}};
    flit.be = '1;
    flit.poison = {3'($urandom), poison};
    return flit;
  endfunction

  function automatic rsp_flit_t answer_of(input txn_id_t id, input int target);
    rsp_flit_t flit;
    flit = '0;
    flit.txn_id = id;
    flit.src_id = node_of(target);
    flit.tgt_id = NODE_ID;
    flit.opcode = RSP_SNP_RESP;
    flit.resp = RESP_I;
    flit.resp_err = RESP_ERR_OK;
    if ($urandom_range(999) < bad_pct * 10) begin
      case ($urandom_range(
          2
      ))
        0: flit.resp = RESP_SC;
        1: flit.resp_err = RESP_ERR_NDERR;
        default: flit.opcode = RSP_COMP_ACK;
      endcase
    end
    return flit;
  endfunction

  // Drive one cycle of inputs from the state before the edge
  task automatic drive();
    int pick;

    alloc_valid = 1'b0;
    alloc = '0;
    rsp_valid = 1'b0;
    rsp = '0;
    dat_valid = 1'b0;
    dat = '0;

    // Allocate planned or random operations
    if (free_slots > 0) begin
      if (plans.size() != 0 && plans[0].at <= cycle) begin
        allocate(plans[0].rn, plans[0].kind, plans[0].poison, plans[0].beat_delay);
        void'(plans.pop_front());
      end else if (random_allocs && $urandom_range(99) < alloc_pct) begin
        rn_idx_t rn;
        rn = pick_requester();
        allocate(rn, pick_kind(rn), $urandom_range(99) < poison_pct, $urandom_range(8));
      end
    end

    // Send the oldest due answer, or a stray
    pick = -1;
    foreach (answers[i]) begin
      if (pick < 0 && answers[i].due <= cycle) begin
        pick = i;
      end
    end
    if (pick >= 0) begin
      send_answer(answers[pick].flit);
      answers.delete(pick);
    end else if ($urandom_range(99) < stray_rsp_pct) begin
      rsp_flit_t flit;
      flit = answer_of(TXN_DVM_BASE + TXN_ID_W'($urandom_range(7)), $urandom_range(NUM_RN - 1));
      if ($urandom_range(3) == 0) begin
        flit.src_id = 7'h0f;
      end
      send_answer(flit);
    end

    // Send the oldest due data beat, or a stray
    pick = -1;
    foreach (beats[i]) begin
      if (pick < 0 && beats[i].due <= cycle) begin
        pick = i;
      end
    end
    if (pick >= 0) begin
      send_beat(beats[pick].flit);
      beats.delete(pick);
    end else if ($urandom_range(99) < stray_dat_pct) begin
      dat_flit_t flit;
      op_t any;
      any = '{default: 0};
      any.id = TXN_DVM_BASE + TXN_ID_W'($urandom_range(7));
      any.src = node_of($urandom_range(NUM_RN - 1));
      flit = beat_of(any, 1'b0);
      send_beat(flit);
    end

    // Coherent snoops from the snoop engine, held until taken
    if (coherent_taken) begin
      snp_valid = 1'b0;
      coherent_taken = 1'b0;
    end
    if (!snp_valid && $urandom_range(99) < coherent_pct) begin
      snp = '0;
      snp.opcode = SNP_SHARED;
      snp.txn_id = TXN_ID_W'($urandom_range(63));
      snp.tgt_id = node_of($urandom_range(NUM_RNF - 1));
      snp.src_id = NODE_ID;
      snp.addr = (ADDR_W - 3)'({$urandom, $urandom});
      snp_valid = 1'b1;
    end

    rsp_out_ready = $urandom_range(99) < rsp_ready_pct;
    txsnp_ready   = $urandom_range(99) < snp_ready_pct;
  endtask

  // Check one SnpDVMOp flit taken by SNP TX
  task automatic take_flit(input snp_flit_t flit);
    int i;
    int t;
    int part;
    snp_flit_t want;
    i = find_op(flit.txn_id);
    n_flits++;
    if (i < 0) begin
      fail($sformatf("SnpDVMOp with TxnID %h names no live operation", flit.txn_id));
      return;
    end
    if (!casts(ops[i])) begin
      fail($sformatf("operation %0d broadcast without a good beat or target", ops[i].seq));
      return;
    end
    if (ops[i].flits >= 2 * count_of(ops[i].targets)) begin
      fail($sformatf("operation %0d sent more than two flits per target", ops[i].seq));
      return;
    end

    // Older operations have finished their broadcasts, or never broadcast
    for (int j = 0; j < i; j++) begin
      if (!(cast_done(
              ops[j]
          ) || (ops[j].beat_in && !casts(
              ops[j]
          )) || (may_expire(
              ops[j]
          ) && ops[j].flits % 2 == 0))) begin
        fail($sformatf("operation %0d broadcast before older operation %0d", ops[i].seq, ops[j].seq
             ));
      end
    end

    // A Sync goes only once every older operation has finished
    if (ops[i].flits == 0 && kind_of(ops[i]) == 3'd4) begin
      for (int j = 0; j < i; j++) begin
        if (!finished(ops[j]) && !may_expire(ops[j])) begin
          fail($sformatf(
               "Sync %0d broadcast while operation %0d was unfinished", ops[i].seq, ops[j].seq));
        end
      end
    end

    t = nth_target(ops[i].targets, ops[i].flits / 2);
    part = ops[i].flits % 2;
    want = '0;
    want.qos = ops[i].qos;
    want.tgt_id = node_of(t);
    want.src_id = NODE_ID;
    want.txn_id = ops[i].id;
    want.fwd_nid = ops[i].src;
    want.opcode = SNP_DVM_OP;
    want.addr = {(part != 0) ? ops[i].part2 : ops[i].part1, 1'(part)};
    if (flit !== want) begin
      fail($sformatf("operation %0d flit %0d: got %p, want %p", ops[i].seq, ops[i].flits, flit, want
           ));
    end
    ops[i].flits++;
    ops[i].last_flit = cycle;
    if (part == 1) begin
      ops[i].got[t] = 1'b1;
      if (hold_answer.exists(ops[i].seq * NUM_RN + t)) begin
        held_answer[ops[i].seq*NUM_RN+t] = answer_of(ops[i].id, t);
      end else if (!silent[t]) begin
        rsp_item_t item;
        item.due = cycle + (slow[t] ? $urandom_range(answer_max * 4, answer_max * 2) :
                            $urandom_range(answer_max, answer_min));
        item.flit = answer_of(ops[i].id, t);
        answers.push_back(item);
      end
    end
  endtask

  // Check one DBIDResp or Comp taken by ingress
  task automatic take_rsp(input ingress_rsp_t r);
    int i;
    resp_err_e want;
    i = find_op(r.dbid);
    if (i < 0) begin
      fail($sformatf("%s with DBID %h names no live operation", r.opcode.name(), r.dbid));
      return;
    end
    if (r.tgt_id != ops[i].src || r.txn_id != ops[i].txn || r.pcrd_type != '0) begin
      fail($sformatf("operation %0d: response fields %p", ops[i].seq, r));
    end
    if (r.opcode == RSP_DBID_RESP) begin
      if (ops[i].dbid_seen || r.resp_err != RESP_ERR_OK) begin
        fail($sformatf("operation %0d: second or erred DBIDResp", ops[i].seq));
      end
      ops[i].dbid_seen = 1'b1;
      begin
        dat_item_t item;
        item.due  = cycle + 1 + ops[i].beat_delay;
        item.flit = beat_of(ops[i], ops[i].poison_plan);
        beats.push_back(item);
      end
      return;
    end
    if (r.opcode != RSP_COMP) begin
      fail($sformatf("operation %0d: response opcode %s", ops[i].seq, r.opcode.name()));
      return;
    end
    if (!ops[i].dbid_seen || ops[i].comp_seen) begin
      fail($sformatf("operation %0d: Comp before DBIDResp, or twice", ops[i].seq));
    end
    ops[i].comp_seen = 1'b1;
    n_comp++;

    // Work out the completion the specification asks for
    if (ops[i].beat_in && !casts(ops[i])) begin
      want = is_reserved(ops[i]) ? RESP_ERR_NDERR : ops[i].poisoned ? RESP_ERR_DERR : RESP_ERR_OK;
    end else if (ops[i].beat_in && cast_done(
            ops[i]
        ) && ops[i].answered == ops[i].targets && !(may_expire(
            ops[i]
        ) && r.resp_err == RESP_ERR_NDERR)) begin
      want = ops[i].bad ? RESP_ERR_NDERR : RESP_ERR_OK;
    end else if (may_expire(ops[i])) begin
      int missing;
      want = RESP_ERR_NDERR;
      ops[i].expired = 1'b1;
      n_expired++;
      missing = -1;
      for (int t = NUM_RN - 1; t >= 0; t--) begin
        if (ops[i].targets[t] && !ops[i].answered[t]) begin
          missing = t;
        end
      end
      expected_rpts.push_back(record(
                              4'd1,
                              {
                                ops[i].part1, 4'b0
                              },
                              4'b0,
                              (ops[i].flits != 0 && missing >= 0) ? node_of(
                                  missing
                              ) : ops[i].src,
                              ops[i].id,
                              {
                                1'b0, ops[i].src
                              }
                              ));
    end else begin
      fail($sformatf("operation %0d completed before its answers were in", ops[i].seq));
      want = r.resp_err;
    end
    if (r.resp_err != want) begin
      fail($sformatf("operation %0d: Comp %s, want %s", ops[i].seq, r.resp_err.name(), want.name()
           ));
    end
  endtask

  // Note what an expired operation is still owed, once its slot frees and its
  // broadcast is over: the beat if it never arrived, or else the answers of the
  // targets that were sent part 1
  task automatic note_expired(input op_t op);
    rn_vec_t sent;
    int k;
    k = int'(op.id[DVM_ID_W-1:0]);
    if (!op.beat_in) begin
      if (!op.late_beat) begin
        note_dat[k][op.rn] = 1'b1;
      end
      return;
    end
    sent = '0;
    for (int n = 0; n < (op.flits + 1) / 2; n++) begin
      sent[nth_target(op.targets, n)] = 1'b1;
    end
    note_rsp[k] |= sent & ~op.answered & ~op.late;
  endtask

  // Observe the outputs of this cycle
  task automatic observe();
    // Freeing in ring order, after the Comp
    if (slot_freed) begin
      if (ops.size() == 0) begin
        fail("slot freed with no live operation");
      end else begin
        if (!ops[0].comp_seen) begin
          fail($sformatf("slot of operation %0d freed before its Comp", ops[0].seq));
        end
        if (ops[0].expired) begin
          note_expired(ops[0]);
        end
        void'(ops.pop_front());
        free_slots++;
      end
    end

    if (rsp_out_valid && rsp_out_ready) begin
      take_rsp(rsp_out);
    end

    // First DVM flit offered, for the latency
    if (txsnp_valid && txsnp.opcode == SNP_DVM_OP) begin
      int i;
      i = find_op(txsnp.txn_id);
      if (i >= 0 && ops[i].first_valid < 0) begin
        ops[i].first_valid = cycle;
      end
    end

    // SNP TX: each coherent snoop once, unchanged, and DVM flits checked
    if (snp_valid && snp_ready && !(txsnp_valid && txsnp_ready && txsnp == snp)) begin
      fail("coherent snoop taken but not passed on");
    end
    if (txsnp_valid && txsnp_ready) begin
      if (txsnp.opcode == SNP_DVM_OP) begin
        if (snp_ready && snp_valid) begin
          fail("coherent snoop taken with a DVM flit");
        end
        if (snp_valid) begin
          coherent_behind++;
          if (coherent_behind > 1) begin
            fail("coherent snoop waited behind two DVM flits");
          end
        end
        take_flit(txsnp);
      end else begin
        if (!(snp_valid && snp_ready) || txsnp !== snp) begin
          fail("coherent flit at SNP TX that the snoop engine did not offer");
        end
        n_coherent++;
        coherent_behind = 0;
        coherent_taken  = 1'b1;
      end
    end

    if (err_valid) begin
      seen_rpts.push_back(err);
    end

    if (ops.size() != 0 && ops[0].cycle < cycle && idle) begin
      fail("idle with a live operation");
    end
  endtask

  // Run cycles
  task automatic run(input int cycles);
    repeat (cycles) begin
      drive();
      #3;
      observe();
      @(posedge clk);
      #1;
      cycle++;
    end
  endtask

  // Stop new work and wait until every operation has completed and the unit is idle
  task automatic drain();
    int waited;
    random_allocs = 1'b0;
    stray_rsp_pct = 0;
    stray_dat_pct = 0;
    waited = 0;
    while ((ops.size() != 0 || plans.size() != 0 || !idle || answers.size() != 0 ||
            beats.size() != 0 || snp_valid) && waited < DRAIN_LIMIT + int'(cfg.wdog_limit) * TICK) begin
      run(1);
      waited++;
    end
    if (ops.size() != 0 || !idle) begin
      fail($sformatf("not drained: %0d operations live, idle %b", ops.size(), idle));
      foreach (ops[i]) begin
        $display("tb_dvm:   operation %0d id %h flits %0d beat %b comp %b answered %0d of %0d",
                 ops[i].seq, ops[i].id, ops[i].flits, ops[i].beat_in, ops[i].comp_seen, count_of(
                 ops[i].answered), count_of(ops[i].targets));
      end
    end
  endtask

  // Match the records seen against those expected. Reports that arise together
  // are counted one for one, but a later one may carry the content of the latest.
  task automatic check_records(input bit exact);
    bit used[];
    used = new[expected_rpts.size()];
    if (seen_rpts.size() != expected_rpts.size()) begin
      fail($sformatf("%0d DVM records, want %0d", seen_rpts.size(), expected_rpts.size()));
    end
    foreach (seen_rpts[s]) begin
      bit found;
      found = 1'b0;
      foreach (expected_rpts[e]) begin
        if (!found && (!exact || !used[e]) && seen_rpts[s] == expected_rpts[e]) begin
          found   = 1'b1;
          used[e] = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf(
             "unexpected DVM record cause %0d info %h addr %h",
             seen_rpts[s].info[31:28],
             seen_rpts[s].info,
             seen_rpts[s].addr
             ));
      end
    end
    expected_rpts.delete();
    seen_rpts.delete();
  endtask

  task automatic quiet_knobs();
    alloc_pct = 0;
    sync_pct = 0;
    reserved_pct = 0;
    poison_pct = 0;
    bad_pct = 0;
    stray_rsp_pct = 0;
    stray_dat_pct = 0;
    coherent_pct = 0;
    rsp_ready_pct = 100;
    snp_ready_pct = 100;
    answer_min = 3;
    answer_max = 12;
    silent = '0;
    slow = '0;
    random_allocs = 1'b0;
  endtask

  task automatic begin_phase(input string name);
    phase_name = name;
    phase_errors_at = errors;
    $display("tb_dvm: %s", name);
  endtask

  task automatic end_phase(input bit exact);
    drain();
    check_records(exact);
    $display("tb_dvm: %s done, %0d errors", phase_name, errors - phase_errors_at);
  endtask

  // Reset the unit and the model with it, with nothing driven meanwhile
  task automatic reset_all(input int cycles);
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    rsp_valid = 1'b0;
    dat_valid = 1'b0;
    snp_valid = 1'b0;
    coherent_taken = 1'b0;
    rsp_out_ready = 1'b0;
    txsnp_ready = 1'b0;
    ops.delete();
    plans.delete();
    answers.delete();
    beats.delete();
    expected_rpts.delete();
    seen_rpts.delete();
    hold_answer.delete();
    held_answer.delete();
    for (int k = 0; k < DVM_IDS; k++) begin
      note_rsp[k] = '0;
      note_dat[k] = '0;
    end
    seq = 0;
    free_slots = DVM_SLOTS;
    coherent_behind = 0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  function automatic plan_t plan(input int at, input int rn, input int kind, input bit poison,
                                 input int beat_delay);
    plan_t p;
    p.at = at;
    p.rn = RN_IDX_W'(rn);
    p.kind = 3'(kind);
    p.poison = poison;
    p.beat_delay = beat_delay;
    return p;
  endfunction

  // Directed: one TLBI on an idle unit, its latency and its targets
  task automatic case_idle();
    int latency;
    int first;
    begin_phase("idle TLBI, latency and target order");
    quiet_knobs();
    cfg.dvm_rnf_mask = 32'h0000_001e;
    cfg.dvm_rnd_mask = 16'h0003;
    plans.push_back(plan(cycle, 3, 0, 1'b0, 0));
    run(40);
    end_phase(1'b1);

    // Measure with the beat held back, so the unit is idle when it arrives
    begin_phase("idle latency and a broadcast to 47 targets");
    quiet_knobs();
    cfg.dvm_rnf_mask = '1;
    cfg.dvm_rnd_mask = '1;
    plans.push_back(plan(cycle, 5, 1, 1'b0, 20));
    first   = -1;
    latency = -1;
    for (
        int c = 0; c < 200 && (ops.size() == 0 || ops[0].last_flit == 0 || ops[0].flits < 94); c++
    ) begin
      run(1);
      if (ops.size() != 0 && ops[0].first_valid >= 0 && latency < 0) begin
        latency = ops[0].first_valid - ops[0].beat_cycle;
        first   = ops[0].first_valid;
      end
    end
    if (ops.size() == 0 || ops[0].flits != 94) begin
      fail("broadcast to 47 targets did not send 94 flits");
    end else begin
      $display(
          "tb_dvm: data beat at the unit to first SnpDVMOp valid: %0d cycles, %0d at the slice ports",
          latency, latency + 2);
      $display("tb_dvm: broadcast to 47 targets took %0d cycles", ops[0].last_flit - first + 1);
      if (latency + 2 > 6) begin
        fail($sformatf(
             "idle latency %0d cycles at the ports, the specification's limit is 6", latency + 2));
      end
      if (ops[0].last_flit - first + 1 != 94) begin
        fail("a broadcast to 47 targets on an idle channel took other than 94 cycles");
      end
    end
    end_phase(1'b1);
  endtask

  // Directed: reserved type, poisoned payload, no target, and a bad answer
  task automatic case_types();
    begin_phase("reserved type, poisoned payload, no target, bad answer");
    quiet_knobs();
    cfg.dvm_rnf_mask = 32'h0000_0003;
    cfg.dvm_rnd_mask = 16'h0001;
    plans.push_back(plan(cycle, 0, 6, 1'b0, 2));
    plans.push_back(plan(cycle + 1, 1, 0, 1'b1, 2));
    plans.push_back(plan(cycle + 2, 2, 5, 1'b1, 0));
    plans.push_back(plan(cycle + 3, 2, 3, 1'b0, 1));
    run(60);
    end_phase(1'b1);

    begin_phase("no target");
    cfg.dvm_rnf_mask = 32'h0000_0004;
    cfg.dvm_rnd_mask = 16'h0000;
    plans.push_back(plan(cycle, 2, 0, 1'b0, 0));
    plans.push_back(plan(cycle, 2, 4, 1'b0, 3));
    run(40);
    end_phase(1'b1);

    begin_phase("answers that are not SnpResp I OK");
    quiet_knobs();
    cfg.dvm_rnf_mask = 32'h0000_00ff;
    cfg.dvm_rnd_mask = 16'h0000;
    bad_pct = 40;
    for (int k = 0; k < 8; k++) begin
      plans.push_back(plan(cycle + k, 8 + k, k % 4, 1'b0, k % 3));
    end
    run(200);
    end_phase(1'b1);
  endtask

  // Directed: answers out of order over four live slots with a Sync among them
  task automatic case_sync_order();
    begin_phase("out-of-order answers over four slots with a Sync");
    quiet_knobs();
    cfg.dvm_rnf_mask = 32'h0000_000f;
    cfg.dvm_rnd_mask = 16'h0001;
    slow = rn_vec_t'(1) << 2;
    answer_min = 2;
    answer_max = 6;
    plans.push_back(plan(cycle, 5, 0, 1'b0, 0));
    plans.push_back(plan(cycle + 1, 6, 4, 1'b0, 0));
    plans.push_back(plan(cycle + 2, 7, 0, 1'b0, 0));
    plans.push_back(plan(cycle + 3, 8, 0, 1'b0, 0));
    plans.push_back(plan(cycle + 30, 9, 4, 1'b0, 0));
    run(150);
    end_phase(1'b1);

    begin_phase("a TLBI retried ahead of its own Sync");
    quiet_knobs();
    cfg.dvm_rnf_mask = 32'h0000_00ff;
    cfg.dvm_rnd_mask = 16'h0000;
    slow = rn_vec_t'(1) << 1;
    for (int k = 0; k < 4; k++) begin
      plans.push_back(plan(cycle, 10 + k, 0, 1'b0, 4));
    end
    plans.push_back(plan(cycle + 1, 5, 0, 1'b0, 0));
    plans.push_back(plan(cycle + 2, 5, 4, 1'b0, 0));
    run(200);
    end_phase(1'b1);
  endtask

  // Directed: a silent target, expiry, late answers to a reused slot, and
  // service again once the target leaves the mask
  task automatic case_expiry();
    begin_phase("silent target and expiry");
    quiet_knobs();
    cfg.wdog_limit = 12'd2;
    cfg.dvm_rnf_mask = 32'h0000_000f;
    cfg.dvm_rnd_mask = 16'h0004;
    silent = rn_vec_t'(1) << (NUM_RNF + 2);
    plans.push_back(plan(cycle, 0, 0, 1'b0, 0));
    plans.push_back(plan(cycle + 1, 1, 1, 1'b0, 0));
    plans.push_back(plan(cycle + 300, 2, 4, 1'b0, 0));
    plans.push_back(plan(cycle + 301, 3, 2, 1'b0, 0));
    plans.push_back(plan(cycle + 302, 1, 0, 1'b0, 0));

    // The silent target answers the first operation once its slot has been
    // used again
    for (int c = 0; c < 2000 && (ops.size() == 0 || ops[0].seq == 0); c++) begin
      run(1);
    end
    begin
      rsp_item_t item;
      item.due  = cycle + 2;
      item.flit = answer_of(id_of(0), NUM_RNF + 2);
      answers.push_back(item);
    end
    drain();
    check_records(1'b1);
    $display("tb_dvm: %s done, %0d errors", phase_name, errors - phase_errors_at);

    // A beat that never comes: the slot expires before its broadcast
    begin_phase("expiry before the data beat");
    quiet_knobs();
    plans.push_back(plan(cycle, 6, 0, 1'b0, 1000));
    run(10);
    end_phase(1'b1);

    begin_phase("service after the silent target leaves the mask");
    quiet_knobs();
    cfg.dvm_rnd_mask = 16'h0000;
    for (int k = 0; k < 6; k++) begin
      plans.push_back(plan(cycle + k, k, (k == 3) ? 4 : 0, 1'b0, 0));
    end
    run(100);
    end_phase(1'b1);
    if (n_expired == 0) begin
      fail("no slot expired");
    end
    cfg.wdog_limit = 12'hfff;
  endtask

  // Directed: a requester holds its beat until the slot expires, and sends it
  // once its next DVMOp has the slot with the same generation, two uses later
  task automatic case_late_beat();
    int idx;
    begin_phase("a late beat two uses of its slot later");
    quiet_knobs();
    reset_all(2);
    cfg.wdog_limit   = 12'd2;
    cfg.dvm_rnf_mask = 32'h0000_000f;
    cfg.dvm_rnd_mask = 16'h0000;
    plans.push_back(plan(cycle, 0, 0, 1'b0, HELD));
    for (int k = 1; k < 8; k++) begin
      plans.push_back(plan(cycle + k, k % 4, (k == 6) ? 4 : k % 4, 1'b0, 0));
    end
    plans.push_back(plan(cycle + 8, 0, 1, 1'b0, 20));

    // Release the old beat as soon as the new DBIDResp is out
    idx = -1;
    for (int c = 0; c < 3000 && idx < 0; c++) begin
      run(1);
      foreach (ops[i]) begin
        if (ops[i].seq == 8 && ops[i].dbid_seen) begin
          idx = i;
        end
      end
    end
    if (idx < 0 || id_of(8) != id_of(0)) begin
      fail("the third use of slot 0 did not get its DBIDResp");
    end
    foreach (beats[i]) begin
      if (beats[i].due > cycle + HELD / 2) begin
        beats[i].due = cycle;
      end
    end
    run(100);
    end_phase(1'b1);
    if (note_dat[0] != '0) begin
      fail("the late beat's note was not used");
    end
  endtask

  // Directed: a target holds its answer until the slot expires, and sends it
  // once it has both parts of the slot's use two later, before or after its
  // new answer
  task automatic case_late_answer(input bit old_first);
    int key_old;
    int key_new;
    begin_phase(
        old_first ? "a late answer two uses later, ahead of the new answer" :
                            "a late answer two uses later, behind the new answer");
    quiet_knobs();
    reset_all(2);
    cfg.wdog_limit = 12'd2;
    cfg.dvm_rnf_mask = 32'h0000_000f;
    cfg.dvm_rnd_mask = 16'h0000;
    key_old = 0 * NUM_RN + 3;
    key_new = 8 * NUM_RN + 3;
    hold_answer[key_old] = 1'b1;
    hold_answer[key_new] = 1'b1;
    plans.push_back(plan(cycle, 0, 0, 1'b0, 0));
    for (int k = 1; k < 8; k++) begin
      plans.push_back(plan(cycle + k, k % 4, k % 4, 1'b0, 0));
    end
    plans.push_back(plan(cycle + 8, 0, 2, 1'b0, 0));

    // Wait until target 3 has both parts of the third use of slot 0
    for (int c = 0; c < 3000 && !held_answer.exists(key_new); c++) begin
      run(1);
    end
    if (!held_answer.exists(key_old) || !held_answer.exists(key_new)) begin
      fail("target 3 did not receive both operations on slot 0");
    end else begin
      rsp_item_t item;
      item.flit = held_answer[key_old];
      item.due  = cycle + (old_first ? 1 : 40);
      answers.push_back(item);
      item.flit = held_answer[key_new];
      item.due  = cycle + (old_first ? 40 : 1);
      answers.push_back(item);
    end
    run(150);
    end_phase(1'b1);
    if (note_rsp[0] != '0) begin
      fail("the late answer's note was not used");
    end
  endtask

  // Random traffic with backpressure and strays
  task automatic case_random(input int cycles, input bit with_reset);
    begin_phase(
        with_reset ? "random traffic with a reset in mid-broadcast" :
                    "random traffic with backpressure and strays");
    quiet_knobs();
    cfg.dvm_rnf_mask = $urandom;
    cfg.dvm_rnd_mask = 16'($urandom);
    random_allocs = 1'b1;
    alloc_pct = 30;
    sync_pct = 15;
    reserved_pct = 3;
    poison_pct = 3;
    bad_pct = 2;
    stray_rsp_pct = 2;
    stray_dat_pct = 1;
    coherent_pct = 30;
    rsp_ready_pct = 70;
    snp_ready_pct = 75;
    answer_min = 2;
    answer_max = 60;
    slow = rn_vec_t'({$urandom, $urandom}) & rn_vec_t'({$urandom, $urandom});
    if (!with_reset) begin
      run(cycles);
      end_phase(1'b0);
      return;
    end

    // Reset once a broadcast is under way, then allocate in the first cycle after
    run(cycles / 2);
    for (int c = 0; c < DRAIN_LIMIT && !(txsnp_valid && txsnp.opcode == SNP_DVM_OP); c++) begin
      run(1);
    end
    if (!(txsnp_valid && txsnp.opcode == SNP_DVM_OP)) begin
      fail("no broadcast under way to reset in");
    end
    $display("tb_dvm: reset at cycle %0d with %0d operations live", cycle, ops.size());
    reset_all(3);
    if (!idle || txsnp_valid || rsp_out_valid || err_valid || slot_freed) begin
      fail("unit not idle after reset");
    end
    plans.push_back(plan(cycle, 4, 0, 1'b0, 0));
    run(cycles / 2);
    end_phase(1'b0);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    n_ops = 0;
    n_comp = 0;
    n_flits = 0;
    n_coherent = 0;
    n_stray = 0;
    n_bad = 0;
    n_expired = 0;
    n_sync = 0;
    phase_name = "reset";
    cfg = '0;
    cfg.rnf_base = RNF_BASE;
    cfg.rni_base = RNI_BASE;
    cfg.wdog_limit = 12'hfff;
    cfg.dvm_en = 1'b1;
    snp = '0;
    quiet_knobs();
    reset_all(4);

    case_idle();
    case_types();
    case_sync_order();
    case_expiry();
    case_late_beat();
    case_late_answer(1'b1);
    case_late_answer(1'b0);

    // Clear the notes that the silent target left, which would otherwise take
    // its first answer to each noted slot ID
    cfg.wdog_limit = 12'hfff;
    reset_all(2);
    case_random(RANDOM_CYCLES, 1'b0);
    cfg.wdog_limit = LIMIT_OFF;
    case_random(RANDOM_CYCLES / 2, 1'b0);
    cfg.wdog_limit = 12'hfff;
    case_random(RANDOM_CYCLES / 2, 1'b1);

    $display("tb_dvm: %0d operations, %0d Syncs, %0d Comps, %0d DVM flits, %0d coherent snoops",
             n_ops, n_sync, n_comp, n_flits, n_coherent);
    $display("tb_dvm: %0d strays, %0d bad answers, %0d expired slots", n_stray, n_bad, n_expired);
    if (errors == 0) begin
      $display("tb_dvm: PASS");
    end else begin
      $error("tb_dvm: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
