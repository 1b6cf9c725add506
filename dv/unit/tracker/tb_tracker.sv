// Tracker unit testbench

module tb_tracker;

  import ehn_pkg::*;

  localparam int N = TRK_ENTRIES;
  localparam node_id_t HOME_ID = 7'h50;
  localparam int LINES = 12;
  localparam int HANG_LIMIT = 6000;
  localparam int LOCK_SLACK = 80;
  localparam node_id_t STASH_BASE = 7'h60;

  // Flow plans of the tag-pipe model
  localparam int PLAN_MEM = 0;
  localparam int PLAN_SNOOP = 1;
  localparam int PLAN_WR_COMP_DBID = 2;
  localparam int PLAN_WR_DBID = 3;
  localparam int PLAN_COMP = 4;
  localparam int PLAN_SNOOP_COMP = 5;
  localparam int PLAN_ERROR = 6;
  localparam int PLAN_SLC_HIT = 7;
  localparam int PLAN_DMT = 8;
  localparam int PLAN_DCT = 9;
  localparam int PLAN_DWT = 10;
  localparam int PLAN_EXCL = 11;
  localparam int PLAN_ATOMIC = 12;
  localparam int PLAN_STASH_ONCE = 13;
  localparam int PLAN_STASH_WRITE = 14;

  // Flow phases kept in the low bits of ctx
  localparam int PH_FIRST = 0;
  localparam int PH_READ_MEM = 1;
  localparam int PH_READ_SNOOP = 2;
  localparam int PH_READ_DONE = 3;
  localparam int PH_WRITE = 4;
  localparam int PH_WRITE_DONE = 5;
  localparam int PH_COMP = 6;
  localparam int PH_DATALESS_SNOOP = 7;
  localparam int PH_DATALESS_DONE = 8;
  localparam int PH_READ_REFILL = 9;
  localparam int PH_READ_FILL = 10;
  localparam int PH_DIRECT_DONE = 11;
  localparam int PH_DCT = 12;
  localparam int PH_EXCL = 13;
  localparam int PH_ATOMIC_ALU = 14;
  localparam int PH_ATOMIC_DONE = 15;

  // Stash phases carry their fifth bit in ctx[8]
  localparam int PH_STASH_OFFER = 16;
  localparam int PH_STASH_ANSWER = 17;
  localparam int PH_STASH_DONE = 18;

  // Final action of an outcome
  localparam int THEN_NONE = 0;
  localparam int THEN_RESULT = 1;
  localparam int THEN_COMPDATA = 2;
  localparam int THEN_COMP = 3;
  localparam int THEN_REQUEST = 4;

  // Request kinds, classified here from the opcode
  localparam int KIND_READ = 0;
  localparam int KIND_WRITE = 1;
  localparam int KIND_DATALESS = 2;

  typedef struct {
    trk_alloc_t a;
    int kind;
    int alloc_cyc;
    int first_pass_cyc;
    int trk;
    bit started;
    bit done;
    int done_cyc;
    int plan;
    bit want_victim;
    bit victim_first_only;
    bit stall_mem;
    bit ack_manual;
    flow_ctx_t ctx;
    pass_kind_e next_kind;
    bit expect_pass;
    bit inflight;
    bit effective_seen;
    bit has_line;
    int line;
    bit snp_exp;
    bit snp_got;
    bit snp_since;
    snp_result_t snp_res;
    bit mem_exp;
    bit mem_got;
    bit wd_exp;
    bit wd_got;
    bit wd_since;
    wdata_result_t wd_res;
    int then_act;
    resp_t resp;
    resp_err_e resp_err;
    bit dbid_exp;
    rsp_op_e dbid_op;
    resp_err_e dbid_err;
    bit dbid_seen;
    bit comp_seen;
    bit cdata_sent;
    bit cdata_done;
    bit need_ack;
    bit ack_sched;
    bit ack_sent;
    int vb_wait_on;
    int vb_wait_gen;
    logic [3:0] lacked;
    bit waiting;
    int wait_start;
    bit lock;
    way_t lock_way;
    int lock_from;
    bit slc_lock;
    way_t slc_way;
    int slc_out;
    int slc_last_cyc;
    int slc_delay;
    int cdata_cyc;
    int comp_cyc;
    bit err_flow;
    bit single_beat;
    int wd_beats;
    bit may_expire;
    bit absorbed;
    bit absorbed_live;
    bit hold_wdata;
    bit pass_at_expiry;
    bit absorb_deferred;
    bit stall_snp;
    bit stall_alu;
    bit snp_forced;
    bit snp_forced_on;
    bit owed;
    bit contain_exp;
    int wdog_cyc;
    int snp_push_delay;
    bit snp_pushed;
    bit snp_done_sent;
    int snp_done_cyc;
    bit snp_closed;
    bit line_dropping;
    bit direct;
    bit mon_exp;
    bit mon_got;
    bit mon_seen;
    bit mon_exok;
    bit alu_exp;
    bit alu_got;
    bit alu_seen;
    bit alu_derr;
    bit alu_malformed;
    bit has_operand;
    int operand;
    int cdata_line;
    bit early_exp;
    bit early_seen;
    resp_t early_resp;
    resp_err_e early_err;
    bit to_stash;
    bit stash_ack_need;
    int stash_ack_from;
    bit stash_ack_sent;
    bit stash_ack_manual;
    bit stall_stash_snp;
  } req_t;

  typedef struct {
    int due;
    db_evt_t evt;
  } dat_item_t;

  typedef struct {
    int due;
    snp_done_t done;
  } snp_item_t;

  typedef struct {
    int due;
    int done_delay;
    snp_done_t done;
  } snp_cmd_item_t;

  typedef struct {
    int due;
    rsp_flit_t flit;
  } rsp_item_t;

  typedef struct {
    int due;
    slc_ddone_t done;
  } slc_item_t;

  typedef struct {
    int due;
    owner_t tag;
  } sdone_item_t;

  typedef struct {
    int due;
    monitor_rsp_t rsp;
  } mon_item_t;

  typedef struct {
    int due;
    alu_done_t done;
  } alu_item_t;

  typedef struct {
    int due;
    int line;
  } free_item_t;

  typedef struct {
    int due;
    trk_alloc_t a;
    int id;
  } alloc_item_t;

  // DUT signals
  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic alloc_valid;
  trk_alloc_t alloc;
  logic retire_valid;
  qos_class_t retire_class;
  logic irsp_valid;
  ingress_rsp_t irsp;
  logic irsp_ready;
  logic [VB_ENTRIES-1:0] vb_valid;
  line_addr_t [VB_ENTRIES-1:0] vb_addr;
  logic [VB_ENTRIES-1:0] vb_freed;
  logic pres_valid;
  pass_req_t pres;
  logic pres_ready;
  logic preq_valid;
  pass_req_t preq;
  logic preq_ready;
  logic out_valid;
  pass_out_t out;
  logic [11:0] lock_sf_set;
  way_mask_t lock_sf_mask;
  logic [10:0] lock_slc_set;
  way_mask_t lock_slc_mask;
  logic [3:0] resv;
  logic db_freed;
  logic memrd_freed;
  logic memwr_freed;
  logic snp_done_valid;
  snp_done_t snp_done;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic dat_evt_valid;
  db_evt_t dat_evt;
  logic slc_done_valid;
  slc_ddone_t slc_done;
  logic monitor_valid;
  monitor_rsp_t monitor;
  logic alu_done_valid;
  alu_done_t alu_done;
  logic txrsp_valid;
  rsp_flit_t txrsp;
  logic txrsp_ready;
  logic send_valid;
  db_send_t send;
  logic send_ready;
  logic send_done_valid;
  owner_t send_done_tag;
  logic free_valid;
  db_line_t free_line;
  logic snp_cmd_valid;
  owner_t snp_cmd_owner;
  logic close_valid;
  owner_t close_owner;
  logic err_valid;
  err_rpt_t err;
  logic proto_valid;
  err_rpt_t proto;
  logic absorb_clear;
  logic contain_valid;
  line_addr_t contain_addr;
  logic contain_ready;
  logic idle;

  ehn_tracker u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_node_id        (HOME_ID),
      .i_alloc_valid    (alloc_valid),
      .i_alloc          (alloc),
      .o_retire_valid   (retire_valid),
      .o_retire_class   (retire_class),
      .i_irsp_valid     (irsp_valid),
      .i_irsp           (irsp),
      .o_irsp_ready     (irsp_ready),
      .i_vb_valid       (vb_valid),
      .i_vb_addr        (vb_addr),
      .i_vb_freed       (vb_freed),
      .o_pres_valid     (pres_valid),
      .o_pres           (pres),
      .i_pres_ready     (pres_ready),
      .o_preq_valid     (preq_valid),
      .o_preq           (preq),
      .i_preq_ready     (preq_ready),
      .i_out_valid      (out_valid),
      .i_out            (out),
      .i_lock_sf_set    (lock_sf_set),
      .o_lock_sf_mask   (lock_sf_mask),
      .i_lock_slc_set   (lock_slc_set),
      .o_lock_slc_mask  (lock_slc_mask),
      .o_resv           (resv),
      .i_db_freed       (db_freed),
      .i_memrd_freed    (memrd_freed),
      .i_memwr_freed    (memwr_freed),
      .i_snp_cmd_valid  (snp_cmd_valid),
      .i_snp_cmd_owner  (snp_cmd_owner),
      .i_snp_done_valid (snp_done_valid),
      .i_snp_done       (snp_done),
      .i_rsp_valid      (rsp_valid),
      .i_rsp            (rsp),
      .i_dat_evt_valid  (dat_evt_valid),
      .i_dat_evt        (dat_evt),
      .i_slc_done_valid (slc_done_valid),
      .i_slc_done       (slc_done),
      .i_monitor_valid  (monitor_valid),
      .i_monitor        (monitor),
      .i_alu_done_valid (alu_done_valid),
      .i_alu_done       (alu_done),
      .o_txrsp_valid    (txrsp_valid),
      .o_txrsp          (txrsp),
      .i_txrsp_ready    (txrsp_ready),
      .o_send_valid     (send_valid),
      .o_send           (send),
      .i_send_ready     (send_ready),
      .i_send_done_valid(send_done_valid),
      .i_send_done_tag  (send_done_tag),
      .o_free_valid     (free_valid),
      .o_free_line      (free_line),
      .o_close_valid    (close_valid),
      .o_close_owner    (close_owner),
      .o_err_valid      (err_valid),
      .o_err            (err),
      .o_proto_err_valid(proto_valid),
      .o_proto_err      (proto),
      .i_absorb_clear   (absorb_clear),
      .o_contain_valid  (contain_valid),
      .o_contain_addr   (contain_addr),
      .i_contain_ready  (contain_ready),
      .o_idle           (idle)
  );

  // Scoreboard state
  req_t reqs[int];
  int req_count;
  int by_txn[int];
  int trk_owner[N];
  line_addr_t lines[LINES];
  int cyc;
  int checks;
  int errors;
  int last_progress;
  string phase_name;

  // Stimulus queues
  alloc_item_t alloc_q[$];
  dat_item_t dat_q[$];
  snp_item_t snp_q[$];
  snp_cmd_item_t snp_cmd_q[$];
  slc_item_t slc_q[$];
  rsp_item_t rsp_q[$];
  sdone_item_t sdone_q[$];
  mon_item_t mon_q[$];
  alu_item_t alu_q[$];
  ingress_rsp_t irsp_q[$];
  ingress_rsp_t irsp_expect[$];
  free_item_t db_free_q[$];
  int memwr_free_q[$];
  int memrd_free_due;

  // Tag-pipe model state
  pass_out_t out_pipe[int];
  int db_pool[$];
  int db_pool_size;
  int avail[4];
  int live_entries;
  int allocs_by_class[4];
  int retires_by_class[4];
  int done_by_class[4];
  int held_at_done[int];
  int vb_gen[VB_ENTRIES];
  int vb_born[VB_ENTRIES];
  int vb_dies[VB_ENTRIES];
  bit vb_live[VB_ENTRIES];
  line_addr_t vbm_addr[VB_ENTRIES];
  int active[$];
  int db_returning[$];
  int irsp_wait_entries;
  int wdog_seen;
  int absorbed_by_class[4];
  bit clear_pending;
  int db_hold_until;
  int p_vb_race;

  // Coverage counts of the run
  int n_replay;
  int n_vb_wait;
  int n_vb_race;
  int n_chained;
  int n_result;
  int n_error;
  int n_ingress;
  int n_ack;
  int n_merged_free;
  int n_lock_seen;

  // Knobs of the current phase
  int p_pres_ready;
  int p_preq_ready;
  int p_txrsp_ready;
  int p_send_ready;
  int p_victim;
  int p_irsp;
  int p_noise;
  int p_contain_ready;
  int n_contain;
  int n_error_contain;
  line_addr_t contain_q[$];
  int p_slc;
  int slc_delay_max;
  int n_slc;
  int n_slc_multi;
  int n_stray;
  int n_converted;
  int n_closed;
  int n_line_drop;
  int n_direct;
  int n_excl;
  int n_atomic;
  int n_early;
  int n_early_held;
  int n_stash_pull;
  int n_stash_refuse;
  int n_stash_ack;
  rsp_flit_t stray_expect[$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count a check and report a failure
  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_tracker: cycle %0d: %s", cyc, what);
    end
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit coin(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Classify opcodes independently of the package helpers
  function automatic int kind_of(input req_op_e op);
    case (op)
      REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_CLEAN, REQ_READ_SHARED,
      REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE:
      return KIND_READ;
      REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL,
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL,
      REQ_WRITE_UNIQUE_PTL_STASH, REQ_WRITE_UNIQUE_FULL_STASH, REQ_ATOMIC_STORE:
      return KIND_WRITE;
      REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE: return KIND_READ;
      default: return KIND_DATALESS;
    endcase
  endfunction

  function automatic req_op_e random_op(input int kind);
    req_op_e reads [6];
    req_op_e writes[8];
    req_op_e others[6];
    reads = '{
        REQ_READ_NO_SNP,
        REQ_READ_ONCE,
        REQ_READ_CLEAN,
        REQ_READ_SHARED,
        REQ_READ_NOT_SHARED_DIRTY,
        REQ_READ_UNIQUE
    };
    writes = '{
        REQ_WRITE_BACK_FULL,
        REQ_WRITE_BACK_PTL,
        REQ_WRITE_CLEAN_FULL,
        REQ_WRITE_EVICT_FULL,
        REQ_WRITE_UNIQUE_FULL,
        REQ_WRITE_UNIQUE_PTL,
        REQ_WRITE_NO_SNP_FULL,
        REQ_WRITE_NO_SNP_PTL
    };
    others = '{
        REQ_CLEAN_UNIQUE,
        REQ_MAKE_UNIQUE,
        REQ_EVICT,
        REQ_CLEAN_SHARED,
        REQ_CLEAN_INVALID,
        REQ_MAKE_INVALID
    };
    case (kind)
      KIND_READ: return reads[$urandom_range(5)];
      KIND_WRITE: return writes[$urandom_range(7)];
      default: return others[$urandom_range(5)];
    endcase
  endfunction

  // ExpCompAck rule of the protocol
  function automatic bit ack_rule(input req_op_e op);
    case (op)
      REQ_READ_CLEAN, REQ_READ_SHARED, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE,
      REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE:
      return 1'b1;
      REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
      REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL_STASH,
      REQ_WRITE_UNIQUE_FULL_STASH:
      return coin(50);
      default: return 1'b0;
    endcase
  endfunction

  // Build a request to one of the test lines
  function automatic trk_alloc_t make_req(input int line_idx, input req_op_e op,
                                          input req_err_e req_err);
    trk_alloc_t a;
    int src;
    a = '0;
    do begin
      src = $urandom_range(NUM_RN - 1);
      a.txn_id = txn_id_t'($urandom_range(255));
    end while (by_txn.exists(
        src * 256 + int'(a.txn_id)
    ));
    a.opcode = op;
    a.addr = {lines[line_idx], 6'($urandom_range(63))};
    a.src_id = node_id_t'(src);
    a.rn = rn_idx_t'(src);
    a.is_rnf = (src < NUM_RNF);
    a.qos = 4'($urandom_range(15));
    a.qos_class = a.qos[3:2];
    a.size = 3'd6;
    a.exp_comp_ack = ack_rule(op);
    a.err = req_err;
    if (op inside {REQ_WRITE_UNIQUE_PTL_STASH, REQ_WRITE_UNIQUE_FULL_STASH, REQ_STASH_ONCE_UNIQUE,
                   REQ_STASH_ONCE_SHARED}) begin
      a.stash_nid = STASH_BASE + node_id_t'($urandom_range(15));
      a.stash_nid_valid = 1'b1;
    end else if (coin(10)) begin
      a.stash_nid = node_id_t'($urandom_range(127));
    end
    return a;
  endfunction

  // Queue a request for allocation at or after a cycle
  function automatic int queue_req(input trk_alloc_t a, input int due);
    req_t r;
    int   id;
    id = req_count++;
    r = '{default: 0};
    r.a = a;
    r.kind = kind_of(a.opcode);
    r.trk = -1;
    r.vb_wait_on = -1;
    r.need_ack = a.exp_comp_ack;
    r.next_kind = PASS_REQUEST;
    r.expect_pass = (a.err == REQ_ERR_NONE);
    r.err_flow = (a.err != REQ_ERR_NONE);
    r.alloc_cyc = -1;
    reqs[id] = r;
    active.push_back(id);
    by_txn[int'(a.src_id)*256+int'(a.txn_id)] = id;
    alloc_q.push_back('{due: due, a: a, id: id});
    return id;
  endfunction

  function automatic int lookup_txn(input node_id_t src, input txn_id_t txn);
    int key;
    key = int'(src) * 256 + int'(txn);
    if (by_txn.exists(key)) return by_txn[key];
    return -1;
  endfunction

  // Bind a request to the entry that serves it
  function automatic void bind_trk(input int id, input int trk);
    if (reqs[id].trk < 0) begin
      expect_true(
          trk_owner[trk] < 0 || (reqs[trk_owner[trk]].done && !reqs[trk_owner[trk]].absorbed_live),
          $sformatf(
          "entry %0d given to request %0d while request %0d holds it", trk, id, trk_owner[trk]));
      trk_owner[trk] = id;
      reqs[id].trk   = trk;
    end else begin
      expect_true(reqs[id].trk == trk, $sformatf(
                  "request %0d moved from entry %0d to %0d", id, reqs[id].trk, trk));
    end
  endfunction

  // Expect the error flow: the completion of an illegal request, with no pass. A
  // copy-back behind an absorbed line drops its data, so its line is contained.
  function automatic void start_error(input int id, input bit behind_absorbed);
    if (behind_absorbed && dirty_copy_back(id) && !reqs[id].absorbed) begin
      reqs[id].contain_exp = 1'b1;
      contain_q.push_back(line_of(reqs[id].a.addr));
      n_error_contain++;
    end
    reqs[id].owed = 1'b0;
    reqs[id].err_flow = 1'b1;
    reqs[id].started = 1'b1;
    reqs[id].expect_pass = 1'b0;
    reqs[id].effective_seen = 1'b1;
    reqs[id].resp = RESP_I;
    reqs[id].resp_err = RESP_ERR_NDERR;
    reqs[id].snp_exp = 1'b0;
    reqs[id].mem_exp = 1'b0;
    reqs[id].wd_beats = 0;
    if (reqs[id].a.opcode == REQ_DVM_OP) begin
      reqs[id].single_beat = 1'b1;
      reqs[id].dbid_exp = 1'b1;
      reqs[id].dbid_op = RSP_DBID_RESP;
      reqs[id].dbid_err = RESP_ERR_OK;
      reqs[id].wd_exp = 1'b1;
      reqs[id].then_act = THEN_COMP;
    end else if (reqs[id].a.opcode inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP,
                                          REQ_ATOMIC_COMPARE}) begin
      // An atomic sends one beat. AtomicStore completes as a write, the others take
      // DBIDResp for their beat and complete as a read.
      reqs[id].single_beat = 1'b1;
      reqs[id].dbid_exp = 1'b1;
      reqs[id].dbid_err = RESP_ERR_NDERR;
      reqs[id].wd_exp = 1'b1;
      if (reqs[id].a.opcode == REQ_ATOMIC_STORE) begin
        reqs[id].dbid_op  = RSP_COMP_DBID_RESP;
        reqs[id].then_act = THEN_NONE;
      end else begin
        reqs[id].dbid_op  = RSP_DBID_RESP;
        reqs[id].then_act = THEN_COMPDATA;
      end
    end else if (reqs[id].kind == KIND_WRITE) begin
      reqs[id].dbid_exp = 1'b1;
      reqs[id].dbid_op  = RSP_COMP_DBID_RESP;
      reqs[id].dbid_err = RESP_ERR_NDERR;
      reqs[id].wd_exp   = 1'b1;
      reqs[id].then_act = THEN_NONE;
    end else if (reqs[id].kind == KIND_READ) begin
      reqs[id].then_act = THEN_COMPDATA;
    end else begin
      reqs[id].then_act = THEN_COMP;
    end
  endfunction

  // A line is absorbed while an absorbed request holds its entry
  function automatic bit line_absorbed(input line_addr_t line);
    foreach (active[i]) begin
      if (reqs[active[i]].absorbed_live && line_of(reqs[active[i]].a.addr) == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An expired request stops its flow, gets an error completion if none has been
  // sent, and holds its entry until the clear. Requests waiting behind it on its
  // line complete through the error flow.
  function automatic void absorb(input int id);
    req_t r;
    r = reqs[id];

    // A pass offered or in the pipe at expiry returns its outcome first
    if (r.pass_at_expiry) begin
      reqs[id].pass_at_expiry  = 1'b0;
      reqs[id].absorb_deferred = 1'b1;
      return;
    end
    // Expect a containment pass for a snoop decided and not answered, and for data
    // owed to the line that no result pass has written
    if ((r.snp_exp && !r.snp_got) || r.owed) begin
      reqs[id].contain_exp = 1'b1;
      contain_q.push_back(line_of(r.a.addr));
    end
    reqs[id].absorbed = 1'b1;
    reqs[id].absorbed_live = 1'b1;
    reqs[id].expect_pass = 1'b0;
    reqs[id].waiting = 1'b0;
    reqs[id].effective_seen = 1'b1;
    reqs[id].snp_exp = 1'b0;
    reqs[id].mem_exp = 1'b0;
    reqs[id].wd_exp = 1'b0;
    absorbed_by_class[r.a.qos_class]++;
    if (r.done || r.direct || r.early_exp) begin
      reqs[id].then_act = THEN_NONE;
    end else if (r.kind == KIND_READ) begin
      if (!r.cdata_sent) begin
        reqs[id].then_act = THEN_COMPDATA;
        reqs[id].resp = RESP_I;
        reqs[id].resp_err = RESP_ERR_NDERR;
        reqs[id].err_flow = 1'b1;
      end
    end else if (r.kind == KIND_WRITE) begin
      if (!r.dbid_exp) begin
        reqs[id].dbid_exp = 1'b1;
        reqs[id].dbid_op  = RSP_COMP_DBID_RESP;
        reqs[id].dbid_err = RESP_ERR_NDERR;
        reqs[id].then_act = THEN_NONE;
      end else if (r.dbid_op == RSP_DBID_RESP && !r.comp_seen) begin
        reqs[id].then_act = THEN_COMP;
        reqs[id].resp = RESP_I;
        reqs[id].resp_err = RESP_ERR_NDERR;
      end else begin
        reqs[id].then_act = THEN_NONE;
      end
    end else if (!r.comp_seen) begin
      reqs[id].then_act = THEN_COMP;
      reqs[id].resp = RESP_I;
      reqs[id].resp_err = RESP_ERR_NDERR;
    end
    foreach (active[i]) begin
      int k;
      k = active[i];
      if (k != id && !reqs[k].started && !reqs[k].err_flow && reqs[k].alloc_cyc >= 0 && line_of(
              reqs[k].a.addr
          ) == line_of(
              r.a.addr
          )) begin
        start_error(k, 1'b1);
        n_converted++;
      end
    end
    update_done(id);
  endfunction

  // Give a data-buffer line back to the pool later
  function automatic void free_line_later(input int line, input int delay);
    db_free_q.push_back('{due: cyc + delay, line: line});
  endfunction

  // Check whether a request has finished every part of its flow
  function automatic void update_done(input int id);
    req_t r;
    bit   events_in;
    bit   final_ok;
    r = reqs[id];
    if (r.done || !r.effective_seen || r.inflight || r.expect_pass) return;
    events_in = (!r.snp_exp || r.snp_got) && (!r.mem_exp || r.mem_got) && (!r.wd_exp || r.wd_got) &&
        (!r.mon_exp || r.mon_got) && (!r.alu_exp || r.alu_got);
    case (r.then_act)
      THEN_NONE: final_ok = 1'b1;
      THEN_COMPDATA: final_ok = r.cdata_done;
      THEN_COMP: final_ok = r.comp_seen;
      default: final_ok = 1'b0;
    endcase
    // An absorbed direct read may never see its data, and then sends no CompAck
    if (events_in && final_ok && (!r.dbid_exp || r.dbid_seen) &&
        (!r.need_ack || r.ack_sent || (r.absorbed && r.direct)) &&
        (!r.early_exp || r.early_seen) && (!r.stash_ack_need || r.stash_ack_sent) &&
        r.slc_out == 0) begin
      reqs[id].done = 1'b1;
      reqs[id].done_cyc = cyc;
      done_by_class[r.a.qos_class]++;
      last_progress = cyc;
      if (r.has_line && !r.absorbed_live) begin
        held_at_done[r.line] = id;
      end
    end
  endfunction

  // Expect the free of an absorbing entry's line once its completion has been sent
  // and its SLC accesses have reported; a CompAck is not waited for
  function automatic void absorbed_line_check(input int id);
    req_t r;
    bit   sent;
    r = reqs[id];
    if (!r.absorbed_live || r.slc_out != 0) return;
    if (!(r.has_line && !r.line_dropping) && !(r.has_operand && !held_at_done.exists(r.operand)))
      return;
    case (r.then_act)
      THEN_COMPDATA: sent = r.cdata_done;
      THEN_COMP: sent = r.comp_seen;
      default: sent = 1'b1;
    endcase
    if (sent && (!r.dbid_exp || r.dbid_seen)) begin
      if (r.has_line && !r.line_dropping) begin
        reqs[id].line_dropping = 1'b1;
        held_at_done[r.line]   = id;
      end

      // An absorbed atomic gives its operand line back too
      if (r.has_operand) held_at_done[r.operand] = id;
    end
  endfunction

  // Schedule the CompAck once the completion reached the requester
  function automatic void completion_seen(input int id);
    if (reqs[id].need_ack && !reqs[id].ack_manual && !reqs[id].ack_sched) begin
      reqs[id].ack_sched = 1'b1;
      send_ack(id, cyc + rand_range(1, 12));
    end
  endfunction

  function automatic void send_ack(input int id, input int due);
    rsp_flit_t f;
    f = '0;
    f.opcode = RSP_COMP_ACK;
    f.src_id = reqs[id].a.src_id;
    f.tgt_id = HOME_ID;
    f.txn_id = txn_id_t'(reqs[id].trk);
    rsp_q.push_back('{due: due, flit: f});
  endfunction

  // The stash target acknowledges the CompData that it pulled
  function automatic void send_stash_ack(input int id, input int due);
    rsp_flit_t f;
    f = '0;
    f.opcode = RSP_COMP_ACK;
    f.src_id = reqs[id].a.stash_nid;
    f.tgt_id = HOME_ID;
    f.txn_id = txn_id_t'(reqs[id].trk);
    rsp_q.push_back('{due: due, flit: f});
  endfunction

  // Send both write-data beats for a request that got its DBID
  function automatic void send_wdata(input int id, input int dbid);
    db_evt_t e;
    int due;
    if (reqs[id].hold_wdata) return;
    e = '0;
    e.owner = owner_t'(dbid);
    e.opcode = (reqs[id].kind == KIND_WRITE && reqs[id].a.opcode inside {REQ_WRITE_BACK_FULL,
        REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL}) ?
        DAT_COPY_BACK_WR_DATA : DAT_NON_COPY_BACK_WR_DATA;
    e.resp = resp_t'($urandom_range(7));
    e.resp_err = coin(10) ? RESP_ERR_DERR : RESP_ERR_OK;
    e.sunk = reqs[id].err_flow;
    due = cyc + rand_range(1, 10);

    // Send the one beat of a DVMOp or an atomic. In the error flow the data buffer
    // marks it last or not, as the beat parity of a lineless owner happens to stand.
    if (reqs[id].single_beat) begin
      e.data_id = 1'b0;
      e.last = coin(50);
      dat_q.push_back('{due: due, evt: e});
      return;
    end

    // Mark the last flag of an error-flow write on either beat, for the same reason
    e.data_id = 1'b0;
    e.last = reqs[id].err_flow ? coin(50) : 1'b0;
    dat_q.push_back('{due: due, evt: e});
    e.data_id = 1'b1;
    e.last = !e.last;
    dat_q.push_back('{due: due + rand_range(0, 3), evt: e});
  endfunction

  // Pick a test line with no request that may still be live, for a victim
  function automatic int idle_line();
    bit busy [LINES];
    int pick;
    foreach (busy[i]) busy[i] = 1'b0;
    foreach (active[i]) begin
      if (!reqs[active[i]].done || cyc <= reqs[active[i]].done_cyc + LOCK_SLACK) begin
        for (int l = 0; l < LINES; l++) begin
          if (line_of(reqs[active[i]].a.addr) == lines[l]) busy[l] = 1'b1;
        end
      end
    end
    for (int v = 0; v < VB_ENTRIES; v++) begin
      if (vb_live[v]) begin
        for (int l = 0; l < LINES; l++) begin
          if (vbm_addr[v] == lines[l]) busy[l] = 1'b1;
        end
      end
    end
    pick = $urandom_range(LINES - 1);
    for (int k = 0; k < LINES; k++) begin
      if (!busy[(pick+k)%LINES]) return (pick + k) % LINES;
    end
    return -1;
  endfunction

  // Create a victim entry on a line
  function automatic int make_victim(input int line_idx, input int life);
    for (int v = 0; v < VB_ENTRIES; v++) begin
      if (!vb_live[v] && vb_dies[v] + 1 < cyc) begin
        vb_live[v] = 1'b1;
        vb_gen[v]++;
        vb_born[v]  = cyc + 1;
        vb_dies[v]  = cyc + 1 + life;
        vbm_addr[v] = lines[line_idx];
        return v;
      end
    end
    return -1;
  endfunction

  function automatic int victim_on(input line_addr_t line);
    for (int v = 0; v < VB_ENTRIES; v++) begin
      if (vb_live[v] && vbm_addr[v] == line && vb_born[v] <= cyc) return v;
    end
    return -1;
  endfunction

  function automatic int phase_of(input flow_ctx_t c);
    return int'(c[3:0]) + (c[8] ? 16 : 0);
  endfunction

  // Data whose only copy the entry holds: snoop data that passes the dirty state,
  // the data of a copy-back other than WriteEvictFull, and the data of a write whose
  // requester has been told that it completed
  function automatic bit dirty_snoop(input snp_result_t res);
    return res.got_data && (res.data_pd || res.data_ptl);
  endfunction

  function automatic bit completed_write(input req_op_e op);
    return op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_FULL,
        REQ_WRITE_NO_SNP_PTL};
  endfunction

  function automatic bit dirty_copy_back(input int id);
    return !reqs[id].err_flow && reqs[id].a.opcode inside {REQ_WRITE_BACK_FULL,
        REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL};
  endfunction

  function automatic flow_ctx_t stash_ctx(input int phase);
    flow_ctx_t c;
    c = flow_ctx_t'(phase % 16);
    c[8] = 1'b1;
    return c;
  endfunction

  // Decide the outcome of one pass, as the tag pipe would
  function automatic pass_out_t decide(input int id, input pass_req_t p);
    pass_out_t o;
    int phase;
    int v;
    logic [3:0] need;
    logic [3:0] lack;
    bit is_request;
    o = '0;
    o.kind = p.kind;
    o.trk = p.trk;
    phase = int'(p.ctx[3:0]) + (p.ctx[8] ? 16 : 0);
    is_request = (p.kind == PASS_REQUEST);

    // Cancel a pass that meets a live victim entry
    v = victim_on(p.addr);
    if (v >= 0) begin
      o.vb_wait = 1'b1;
      o.vb_idx  = vb_id_t'(v);
      n_vb_wait++;
      if (coin(p_vb_race) && vb_dies[v] > cyc + 6) begin
        vb_dies[v] = cyc + rand_range(1, 6);
        n_vb_race++;
      end
      return o;
    end

    // Resources of the phase
    need = '0;
    case (phase)
      PH_FIRST: begin
        if (reqs[id].kind != KIND_DATALESS) need[LACK_DB] = 1'b1;
        if (reqs[id].plan == PLAN_STASH_ONCE) need[LACK_DB] = 1'b1;
        if (reqs[id].plan == PLAN_MEM) need[LACK_MEMRD] = 1'b1;
        if (reqs[id].plan inside {PLAN_DMT, PLAN_DWT}) begin
          need[LACK_DB] = 1'b0;
          need[LACK_MEMRD] = 1'b1;
        end
        if (reqs[id].want_victim && !(reqs[id].victim_first_only && p.kind == PASS_REPLAY))
          need[LACK_VB] = 1'b1;
      end
      PH_READ_SNOOP: begin
        if (!p.snp.got_data) need[LACK_MEMRD] = 1'b1;
      end
      PH_WRITE, PH_ATOMIC_DONE: begin
        if (p.ctx[4]) need[LACK_MEMWR] = 1'b1;
      end
      PH_DCT: begin
        if (!p.snp.fwded) need[LACK_MEMRD] = 1'b1;
      end
      default: need = '0;
    endcase
    lack = '0;
    for (int r = 0; r < 4; r++) begin
      if (need[r] && (avail[r] == 0 || (is_request && resv[r]))) lack[r] = 1'b1;
    end

    // An atomic takes a second line for its operand
    if (phase == PH_FIRST && reqs[id].plan == PLAN_ATOMIC && avail[LACK_DB] < 2)
      lack[LACK_DB] = 1'b1;
    if (lack != '0) begin
      o.replay = 1'b1;
      o.lack   = lack;
      n_replay++;
      return o;
    end
    for (int r = 0; r < 4; r++) begin
      if (need[r]) avail[r]--;
    end

    // Take a line and perhaps make a victim
    if (need[LACK_DB]) begin
      o.has_line = 1'b1;
      o.line = db_line_t'(db_pool.pop_front());
    end
    if (phase == PH_FIRST && reqs[id].plan == PLAN_ATOMIC) begin
      avail[LACK_DB]--;
      o.has_operand  = 1'b1;
      o.operand_line = db_line_t'(db_pool.pop_front());
    end
    if (need[LACK_VB]) begin
      int line_idx;
      line_idx = idle_line();
      if (line_idx < 0 || make_victim(line_idx, rand_range(20, 120)) < 0) begin
        avail[LACK_VB]++;
      end
    end

    o.resp_err = RESP_ERR_OK;
    case (phase)
      PH_FIRST: begin
        o.sf_lock  = 1'b1;
        o.sf_way   = way_t'($urandom_range(15));
        o.slc_lock = coin(15);
        o.slc_way  = way_t'($urandom_range(15));
        case (reqs[id].plan)
          PLAN_MEM: begin
            o.exp_mem = 1'b1;
            o.then_compdata = 1'b1;
            o.resp = coin(50) ? RESP_UC : RESP_SC;
            o.ctx = flow_ctx_t'(PH_READ_MEM);
          end
          PLAN_SNOOP: begin
            o.exp_snoop = 1'b1;
            o.then_result = 1'b1;
            o.ctx = flow_ctx_t'(PH_READ_SNOOP);
          end
          PLAN_WR_COMP_DBID, PLAN_WR_DBID: begin
            o.send_dbid = 1'b1;
            o.dbid_op = (reqs[id].plan == PLAN_WR_DBID) ? RSP_DBID_RESP : RSP_COMP_DBID_RESP;
            o.exp_wdata = 1'b1;
            o.exp_snoop = reqs[id].snp_forced ? reqs[id].snp_forced_on : coin(30);
            o.then_result = 1'b1;
            o.ctx = flow_ctx_t'(PH_WRITE);
            o.ctx[4] = coin(60);
          end
          PLAN_SLC_HIT: begin
            o.then_compdata = 1'b1;
            o.exp_slc = 1'b1;
            o.resp = coin(50) ? RESP_UC : RESP_SC;
            o.ctx = flow_ctx_t'(PH_READ_DONE);
          end
          PLAN_COMP: begin
            o.then_comp = 1'b1;
            o.resp = coin(50) ? RESP_UC : RESP_I;
            o.ctx = flow_ctx_t'(PH_COMP);
          end
          PLAN_DMT: begin
            o.direct = 1'b1;
            o.exp_mem = 1'b1;
            o.ctx = flow_ctx_t'(PH_DIRECT_DONE);
            n_direct++;
          end
          PLAN_DCT: begin
            o.direct = 1'b1;
            o.exp_snoop = 1'b1;
            o.then_result = 1'b1;
            o.ctx = flow_ctx_t'(PH_DCT);
          end
          PLAN_DWT: begin
            o.dwt = 1'b1;
            o.exp_mem = 1'b1;
            o.exp_snoop = coin(30);
            o.then_comp = 1'b1;
            o.resp = RESP_I;
            o.resp_err = coin(30) ? RESP_ERR_EXOK : RESP_ERR_OK;
            o.ctx = flow_ctx_t'(PH_COMP);
            n_direct++;
          end
          PLAN_EXCL: begin
            o.exp_monitor = 1'b1;
            o.ctx = flow_ctx_t'(PH_EXCL);
          end
          PLAN_ATOMIC: begin
            o.send_dbid = 1'b1;
            o.dbid_op = RSP_DBID_RESP;
            o.exp_wdata = 1'b1;
            o.exp_snoop = reqs[id].snp_forced ? reqs[id].snp_forced_on : coin(50);
            o.then_result = 1'b1;
            o.ctx = flow_ctx_t'(PH_ATOMIC_ALU);
          end
          PLAN_STASH_ONCE: begin
            o.comp_now = 1'b1;
            o.resp = RESP_I;
            o.exp_snoop = coin(50);
            o.exp_mem = coin(50);
            o.then_result = 1'b1;
            o.ctx = stash_ctx(PH_STASH_OFFER);
          end
          PLAN_STASH_WRITE: begin
            o.send_dbid = 1'b1;
            o.dbid_op = RSP_COMP_DBID_RESP;
            o.exp_wdata = 1'b1;
            o.exp_snoop = coin(30);
            o.then_result = 1'b1;
            o.ctx = stash_ctx(PH_STASH_OFFER);
          end
          default: begin
            o.exp_snoop = 1'b1;
            o.then_result = 1'b1;
            o.ctx = flow_ctx_t'(PH_DATALESS_SNOOP);
          end
        endcase
      end
      PH_READ_SNOOP: begin
        o.resp = p.snp.got_data ? RESP_SC : RESP_UC;
        o.resp_err = p.snp.resp_err;
        o.exp_mem = !p.snp.got_data;
        if (!p.snp.got_data && coin(50)) begin
          o.then_result = 1'b1;
          o.ctx = flow_ctx_t'(PH_READ_FILL);
        end else begin
          o.then_compdata = 1'b1;
          o.ctx = flow_ctx_t'(p.snp.got_data ? PH_READ_DONE : PH_READ_REFILL);
        end
      end
      PH_READ_FILL: begin
        o.then_compdata = 1'b1;
        o.resp = RESP_UC;
        o.ctx = flow_ctx_t'(PH_READ_DONE);
      end
      PH_WRITE: begin
        o.ctx = flow_ctx_t'(PH_WRITE_DONE);
        o.line_handed = p.ctx[4];
        if (reqs[id].plan == PLAN_WR_DBID) begin
          o.then_comp = 1'b1;
          o.resp = RESP_I;
          o.resp_err = p.wdata.resp_err;
        end
      end
      PH_DATALESS_SNOOP: begin
        o.then_comp = 1'b1;
        o.resp = RESP_UC;
        o.ctx = flow_ctx_t'(PH_DATALESS_DONE);
      end
      PH_DCT: begin
        if (p.snp.fwded) begin
          o.direct = 1'b1;
          o.ctx = flow_ctx_t'(PH_DIRECT_DONE);
          n_direct++;
        end else begin
          o.exp_mem = 1'b1;
          o.then_compdata = 1'b1;
          o.resp = RESP_UC;
          o.ctx = flow_ctx_t'(PH_READ_DONE);
        end
      end
      PH_EXCL: begin
        o.then_comp = 1'b1;
        o.resp = p.exok ? RESP_UC : RESP_SC;
        o.resp_err = p.exok ? RESP_ERR_EXOK : RESP_ERR_OK;
        o.ctx = flow_ctx_t'(PH_COMP);
        n_excl++;
      end
      PH_ATOMIC_ALU: begin
        o.exp_alu = 1'b1;
        o.then_result = 1'b1;
        o.ctx = flow_ctx_t'(PH_ATOMIC_DONE);
        o.ctx[4] = coin(50);
      end
      PH_ATOMIC_DONE: begin
        o.ctx = flow_ctx_t'(PH_WRITE_DONE);
        o.line_handed = p.ctx[4];
        o.resp = RESP_I;
        o.resp_err = p.alu_malformed ? RESP_ERR_NDERR : (p.alu_derr ? RESP_ERR_DERR : RESP_ERR_OK);
        if (reqs[id].a.opcode == REQ_ATOMIC_STORE) begin
          o.then_comp = 1'b1;
        end else begin
          o.then_compdata = 1'b1;
        end
        n_atomic++;
      end
      PH_STASH_OFFER: begin
        o.exp_snoop = 1'b1;
        o.then_result = 1'b1;
        o.ctx = stash_ctx(PH_STASH_ANSWER);
      end
      PH_STASH_ANSWER: begin
        o.ctx = stash_ctx(PH_STASH_DONE);
        if (p.snp.data_pull) begin
          o.then_compdata = 1'b1;
          o.to_stash = 1'b1;
          o.resp = coin(50) ? RESP_UC : RESP_SC;
          n_stash_pull++;
        end else begin
          o.resp = coin(50) ? RESP_UC : RESP_I;
          n_stash_refuse++;
        end
      end
      default: begin
        expect_true(1'b0, $sformatf("request %0d passed in phase %0d", id, phase));
      end
    endcase
    o.ctx[7:5] = 3'($urandom_range(7));
    if (coin(p_slc)) o.exp_slc = 1'b1;
    return o;
  endfunction

  // Check a pass offered by the tracker and return its request
  function automatic int check_pass(input pass_req_t p);
    int id;
    id = -1;
    if (p.kind == PASS_REQUEST && (trk_owner[p.trk] < 0 || reqs[trk_owner[p.trk]].done ||
                                   !reqs[trk_owner[p.trk]].started)) begin

      // First pass: the oldest waiting request of the line
      foreach (active[i]) begin
        int k;
        k = active[i];
        if (id < 0 && !reqs[k].started && reqs[k].alloc_cyc >= 0 &&
            reqs[k].a.err == REQ_ERR_NONE && line_of(
                reqs[k].a.addr
            ) == p.addr) begin
          id = k;
        end
      end
      expect_true(id >= 0, $sformatf(
                  "request pass of entry %0d for line %h matches no request", p.trk, p.addr));
      if (id < 0) return -1;
      bind_trk(id, int'(p.trk));
      reqs[id].started = 1'b1;
      reqs[id].first_pass_cyc = cyc;
      foreach (active[i]) begin
        if (active[i] < id && reqs[active[i]].a.err == REQ_ERR_NONE && line_of(
                reqs[active[i]].a.addr
            ) == p.addr && reqs[active[i]].done_cyc >= reqs[id].alloc_cyc) begin
          n_chained++;
          break;
        end
      end
      foreach (active[i]) begin
        int k;
        k = active[i];
        if (k < id && reqs[k].a.err == REQ_ERR_NONE && line_of(reqs[k].a.addr) == p.addr) begin
          expect_true(reqs[k].done && reqs[k].done_cyc < cyc, $sformatf(
                      "request %0d passed before request %0d of its line finished", id, k));
        end
      end
      for (int v = 0; v < VB_ENTRIES; v++) begin
        expect_true(!(vb_live[v] && vbm_addr[v] == p.addr && vb_born[v] <= reqs[id].alloc_cyc),
                    $sformatf(
                    "request %0d (allocated %0d) passed while victim %0d (%0d to %0d) was live",
                    id,
                    reqs[id].alloc_cyc,
                    v,
                    vb_born[v],
                    vb_dies[v]
                    ));
      end
      expect_true(
          p.opcode == reqs[id].a.opcode && p.rn == reqs[id].a.rn &&
                  p.is_rnf == reqs[id].a.is_rnf && p.qos_class == reqs[id].a.qos_class &&
                  p.exp_comp_ack == reqs[id].a.exp_comp_ack,
          $sformatf("request pass fields of request %0d", id));
    end else begin
      id = trk_owner[p.trk];
      expect_true(id >= 0 && !reqs[id].done, $sformatf(
                  "pass of entry %0d, which serves no request", p.trk));
      if (id < 0) return -1;
    end

    // Every pass
    expect_true(reqs[id].expect_pass && !reqs[id].inflight, $sformatf(
                "unexpected pass of request %0d", id));
    expect_true(
        p.kind == reqs[id].next_kind, $sformatf(
        "request %0d pass kind %s, expected %s", id, p.kind.name(), reqs[id].next_kind.name()));
    expect_true(p.ctx == reqs[id].ctx, $sformatf(
                "request %0d pass ctx %h, expected %h", id, p.ctx, reqs[id].ctx));
    expect_true(
        p.stash_nid == reqs[id].a.stash_nid && p.stash_nid_valid == reqs[id].a.stash_nid_valid,
        $sformatf("request %0d pass stash target", id));
    expect_true(p.has_line == reqs[id].has_line && (!p.has_line || int'(p.line) == reqs[id].line),
                $sformatf("request %0d pass line", id));
    expect_true(p.snp_valid == reqs[id].snp_since && (!p.snp_valid || p.snp == reqs[id].snp_res),
                $sformatf("request %0d pass snoop result", id));
    expect_true(
        p.wdata_valid == reqs[id].wd_since && (!p.wdata_valid || p.wdata == reqs[id].wd_res),
        $sformatf("request %0d pass write-data result", id));
    expect_true(p.lacked == ((p.kind == PASS_REPLAY) ? reqs[id].lacked : 4'b0), $sformatf(
                "request %0d pass lacked %b", id, p.lacked));
    expect_true(
        p.monitor_done == reqs[id].mon_seen && (!p.monitor_done || p.exok == reqs[id].mon_exok),
        $sformatf("request %0d pass monitor answer", id));
    expect_true(
        p.alu_done == reqs[id].alu_seen && (!p.alu_done || (p.alu_derr == reqs[id].alu_derr &&
                                                            p.alu_malformed == reqs[id].alu_malformed)),
        $sformatf("request %0d pass atomic compute result", id));
    expect_true(
        p.has_operand == reqs[id].has_operand &&
            (!p.has_operand || int'(p.operand_line) == reqs[id].operand),
        $sformatf("request %0d pass operand line", id));
    if (reqs[id].vb_wait_on >= 0) begin
      int v;
      v = reqs[id].vb_wait_on;
      expect_true(!(vb_live[v] && vb_gen[v] == reqs[id].vb_wait_gen), $sformatf(
                  "request %0d passed before victim %0d was freed", id, v));
      reqs[id].vb_wait_on = -1;
    end

    // Oldest-first claim among replays waiting for one resource
    if (p.kind == PASS_REPLAY && $onehot(p.lacked)) begin
      foreach (active[i]) begin
        int k;
        k = active[i];
        if (k < id && reqs[k].waiting && reqs[k].lacked == p.lacked &&
            reqs[k].wait_start < reqs[id].wait_start) begin
          expect_true(1'b0, $sformatf("replay of request %0d went ahead of older request %0d", id, k
                      ));
        end
      end
    end
    if (p.kind == PASS_RESULT) n_result++;
    reqs[id].waiting = 1'b0;
    reqs[id].inflight = 1'b1;
    reqs[id].expect_pass = 1'b0;
    return id;
  endfunction

  // Apply an outcome to the scoreboard when the tracker takes it
  function automatic void apply_outcome(input pass_out_t o);
    int id;
    id = trk_owner[o.trk];
    reqs[id].inflight = 1'b0;
    if (o.vb_wait) begin
      reqs[id].expect_pass = 1'b1;
      reqs[id].vb_wait_on  = int'(o.vb_idx);
      reqs[id].vb_wait_gen = vb_gen[o.vb_idx];
      return;
    end
    if (o.replay) begin
      reqs[id].expect_pass = 1'b1;
      reqs[id].next_kind = PASS_REPLAY;
      reqs[id].lacked = o.lack;
      reqs[id].waiting = 1'b1;
      reqs[id].wait_start = cyc;
      return;
    end
    reqs[id].lacked = '0;
    if (o.exp_slc) begin
      reqs[id].slc_out++;
      n_slc++;
      if (reqs[id].slc_out > 1) n_slc_multi++;
    end
    if (reqs[id].snp_exp) reqs[id].snp_since = 1'b0;
    if (reqs[id].wd_exp) reqs[id].wd_since = 1'b0;

    // Every pass of the model writes the data that it carries, but for the ALU pass of
    // an atomic and the stash offer, which keep it in the line for a later result pass,
    // and a first pass that leads to a result pass, which carries no data yet
    if (!(phase_of(reqs[id].ctx) inside {PH_ATOMIC_ALU, PH_STASH_OFFER}) &&
        !(phase_of(reqs[id].ctx) == PH_FIRST && o.then_result)) begin
      reqs[id].owed = 1'b0;
    end

    // A write told by CompDBIDResp that it completed owes its data from then on
    if (o.send_dbid && o.dbid_op == RSP_COMP_DBID_RESP && completed_write(reqs[id].a.opcode)) begin
      reqs[id].owed = 1'b1;
    end
    reqs[id].effective_seen = 1'b1;
    reqs[id].ctx = o.ctx;
    reqs[id].snp_exp = o.exp_snoop;
    reqs[id].snp_got = 1'b0;
    reqs[id].mem_exp = o.exp_mem;
    reqs[id].mem_got = 1'b0;
    reqs[id].wd_exp = o.exp_wdata;
    reqs[id].wd_got = 1'b0;
    reqs[id].mon_exp = o.exp_monitor;
    reqs[id].mon_got = 1'b0;
    reqs[id].alu_exp = o.exp_alu;
    reqs[id].alu_got = 1'b0;
    reqs[id].direct = o.direct;
    reqs[id].resp = o.resp;
    reqs[id].resp_err = o.resp_err;
    if (reqs[id].early_exp && !reqs[id].early_seen) n_early_held++;
    if (o.comp_now) begin
      expect_true(!reqs[id].early_exp, $sformatf("request %0d given a second early Comp", id));
      reqs[id].early_exp  = 1'b1;
      reqs[id].early_resp = o.resp;
      reqs[id].early_err  = o.resp_err;
      n_early++;
    end
    reqs[id].to_stash = o.to_stash;
    if (o.to_stash) begin
      reqs[id].stash_ack_need = 1'b1;
      reqs[id].stash_ack_from = cyc + 1;
    end
    if (o.has_operand) begin
      reqs[id].has_operand = 1'b1;
      reqs[id].operand = int'(o.operand_line);
    end
    if (o.send_dbid) begin
      reqs[id].dbid_exp = 1'b1;
      reqs[id].dbid_op  = o.dbid_op;
      reqs[id].dbid_err = o.resp_err;
    end
    if (o.line_handed) begin
      free_line_later(reqs[id].line, rand_range(5, 25));
      memwr_free_q.push_back(cyc + rand_range(10, 40));
      reqs[id].has_line = 1'b0;
    end else if (o.has_line) begin
      reqs[id].has_line = 1'b1;
      reqs[id].line = int'(o.line);
    end
    if (o.sf_lock) begin
      reqs[id].lock = 1'b1;
      reqs[id].lock_way = o.sf_way;
      reqs[id].lock_from = cyc + 1;
    end
    if (o.slc_lock) begin
      reqs[id].slc_lock = 1'b1;
      reqs[id].slc_way  = o.slc_way;
    end
    if (o.exp_monitor) reqs[id].then_act = THEN_REQUEST;
    else if (o.then_result) reqs[id].then_act = THEN_RESULT;
    else if (o.then_compdata) reqs[id].then_act = THEN_COMPDATA;
    else if (o.then_comp) reqs[id].then_act = THEN_COMP;
    else reqs[id].then_act = THEN_NONE;
    if (o.then_result) begin
      reqs[id].next_kind = PASS_RESULT;
    end else if (o.exp_monitor) begin
      reqs[id].next_kind = PASS_REQUEST;
    end

    // The requester of a direct transfer acknowledges the data it got from elsewhere
    if (o.direct && !o.then_result && reqs[id].need_ack && !reqs[id].ack_manual &&
        !reqs[id].ack_sched) begin
      reqs[id].ack_sched = 1'b1;
      send_ack(id, cyc + rand_range(1, 40));
    end
    event_check(id);
    update_done(id);
  endfunction

  // After an event: a result pass becomes due once every expected event is in
  function automatic void event_check(input int id);
    req_t r;
    r = reqs[id];
    if (r.absorbed) return;
    if (r.effective_seen && (r.then_act == THEN_RESULT || r.then_act == THEN_REQUEST) &&
        (!r.snp_exp || r.snp_got) && (!r.mem_exp || r.mem_got) && (!r.wd_exp || r.wd_got) &&
        (!r.mon_exp || r.mon_got) && (!r.alu_exp || r.alu_got)) begin
      reqs[id].expect_pass = 1'b1;
      reqs[id].then_act = THEN_NONE;
    end
  endfunction

  // Dispatch the events that an effective outcome started
  function automatic void dispatch(input int id, input pass_out_t o, input int s5);
    if (o.vb_wait || o.replay) return;
    if (o.exp_mem) begin
      db_evt_t e;
      int due;
      e = '0;
      e.owner = owner_t'(o.trk);
      e.opcode = DAT_COMP_DATA;
      e.resp = o.resp;
      due = s5 + (reqs[id].stall_mem ? 1500 : rand_range(1, 30));
      dat_q.push_back('{due: due, evt: e});
      e.data_id = 1'b1;
      e.last = 1'b1;
      dat_q.push_back('{due: due + rand_range(0, 2), evt: e});
    end
    if (o.exp_monitor) begin
      monitor_rsp_t m;
      m.op   = MONITOR_EXCL_STORE;
      m.trk  = o.trk;
      m.exok = coin(50);
      mon_q.push_back('{due: s5 + MONITOR_LATENCY, rsp: m});
    end
    if (o.exp_alu) begin
      alu_done_t d;
      d.trk = o.trk;
      d.derr = coin(20);
      d.malformed = coin(10);
      alu_q.push_back('{due: s5 + (reqs[id].stall_alu ? 900 : ALU_LATENCY + rand_range(0, 3)),
                      done: d});
    end
    if (o.exp_slc) begin
      slc_ddone_t d;
      int delay;
      d = slc_ddone_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      d.trk = o.trk;
      d.trk_valid = 1'b1;
      delay = (reqs[id].slc_delay > 0) ? reqs[id].slc_delay : rand_range(3, slc_delay_max);
      slc_q.push_back('{due: s5 + delay, done: d});
    end
    if (o.exp_snoop) begin
      snp_done_t d;
      int delay;
      d.owner  = owner_t'(o.trk);
      d.result = snp_result_t'({$urandom(), $urandom()});
      if (reqs[id].stash_ack_manual) d.result.data_pull = 1'b1;
      delay = (reqs[id].snp_push_delay > 0) ?
          reqs[id].snp_push_delay : (coin(70) ? 0 : rand_range(1, 8));
      snp_cmd_q.push_back('{due: s5 + delay,
                          done_delay:
                          (
                          reqs[id].stall_snp
                          || (
                          reqs[id].stall_stash_snp
                          &&
                          o.ctx[8]
                          &&
                          o.ctx[3:0]
                          == 4'(
                          PH_STASH_ANSWER % 16
                          )
                          )
                          ) ?
                          -1
                          :
                          rand_range
                          (
                              3, 40
                          ),
                          done: d});
    end
  endfunction

  // Run a pass down the model pipe; the outcome comes back at S6
  function automatic void take_pass(input int id, input pass_req_t p);
    int slot;
    slot = cyc + 5;
    while (out_pipe.exists(slot)) slot++;
    out_pipe[slot] = decide(id, p);
    dispatch(id, out_pipe[slot], slot - 1);
  endfunction

  // Expected way-lock masks of a set
  task automatic check_locks();
    way_mask_t must_sf;
    way_mask_t may_sf;
    way_mask_t must_slc;
    way_mask_t may_slc;
    must_sf  = '0;
    may_sf   = '0;
    must_slc = '0;
    may_slc  = '0;
    foreach (active[i]) begin
      int id;
      id = active[i];
      if (reqs[id].trk >= 0 && (!reqs[id].done || cyc <= reqs[id].done_cyc + LOCK_SLACK ||
                                reqs[id].absorbed_live)) begin
        if (reqs[id].lock && reqs[id].lock_from <= cyc && line_of(
                reqs[id].a.addr
            ) % SF_SETS_FULL == int'(lock_sf_set)) begin
          if (!reqs[id].done || reqs[id].absorbed_live) must_sf[reqs[id].lock_way] = 1'b1;
          may_sf[reqs[id].lock_way] = 1'b1;
        end
        if (reqs[id].slc_lock && reqs[id].lock_from <= cyc && line_of(
                reqs[id].a.addr
            ) % SLC_SETS_FULL == int'(lock_slc_set)) begin
          if (!reqs[id].done || reqs[id].absorbed_live) must_slc[reqs[id].slc_way] = 1'b1;
          may_slc[reqs[id].slc_way] = 1'b1;
        end
      end
    end
    if (must_sf != '0) n_lock_seen++;
    expect_true((lock_sf_mask & must_sf) == must_sf && (lock_sf_mask & ~may_sf) == '0, $sformatf(
                "SF lock mask %h of set %0d, expected %h (may %h)",
                lock_sf_mask,
                lock_sf_set,
                must_sf,
                may_sf
                ));
    expect_true((lock_slc_mask & must_slc) == must_slc && (lock_slc_mask & ~may_slc) == '0,
                $sformatf(
                "SLC lock mask %h of set %0d, expected %h (may %h)",
                lock_slc_mask,
                lock_slc_set,
                must_slc,
                may_slc
                ));
  endtask

  // One clock of the models: check what the tracker did, then drive the next cycle
  task automatic step();
    int id;
    bit driven;
    bit wd_hit;
    @(posedge clk);

    // Reservations while a replay waits for a resource
    for (int r = 0; r < 4; r++) begin
      bit want;
      want = 1'b0;
      foreach (active[i]) begin
        if (reqs[active[i]].waiting && reqs[active[i]].lacked[r] &&
            reqs[active[i]].wait_start < cyc && !reqs[active[i]].may_expire) begin
          want = 1'b1;
        end
      end
      if (want)
        expect_true(resv[r], $sformatf("resource %0d not reserved for a waiting replay", r));
    end
    check_locks();

    // Watchdog reports
    if (err_valid) begin
      id = -1;

      // Match the entry first, else the oldest request of the line not yet bound to one
      foreach (active[i]) begin
        int k;
        bit same_line;
        k = active[i];
        same_line = (line_of(reqs[k].a.addr) == line_of(err.addr));
        if (reqs[k].may_expire && !reqs[k].absorbed && !reqs[k].absorb_deferred && same_line) begin
          if (reqs[k].trk == int'(err.info[5:0]) || (reqs[k].trk < 0 && id < 0)) id = k;
        end
      end
      if (id >= 0) bind_trk(id, int'(err.info[5:0]));
      wdog_seen++;
      $display("tb_tracker: cycle %0d: watchdog report for entry %0d, request %0d", cyc,
               err.info[5:0], id);
      expect_true(id >= 0 && reqs[id].may_expire && !reqs[id].absorbed && !reqs[id].absorb_deferred,
                  $sformatf(
                  "watchdog report for entry %0d, which serves no stalled request", err.info[5:0]));
      if (id >= 0) begin
        req_t  r;
        addr_t line_base;
        r = reqs[id];
        line_base = {line_of(r.a.addr), 6'b0};
        reqs[id].wdog_cyc = cyc;

        // A pass offered or in the pipe at expiry returns its outcome before the absorb
        if (reqs[id].inflight || (pres_valid && int'(pres.trk) == r.trk) ||
            (preq_valid && int'(preq.trk) == r.trk)) begin
          reqs[id].pass_at_expiry = 1'b1;
        end
        absorb(id);
        expect_true(
            err.addr == line_base && int'(err.info[5:0]) == r.trk &&
                    err.info[11:6] == r.a.opcode && err.sev == ERR_SEV_UNCORR,
            "watchdog report fields");
        expect_true(
            cyc >= r.alloc_cyc + (int'(cfg.wdog_limit) - 1) * 256 &&
                    cyc <= r.alloc_cyc + int'(cfg.wdog_limit) * 256 + 8,
            $sformatf("watchdog report at cycle %0d for allocation at %0d", cyc, r.alloc_cyc));
      end
    end

    // Containment passes: one for each line that an expiry left unknown
    if (contain_valid && contain_ready) begin
      int found;
      found = -1;
      foreach (contain_q[k]) begin
        if (contain_q[k] == contain_addr && found < 0) found = k;
      end
      expect_true(
          found >= 0, $sformatf(
          "containment pass for line %h, which no expired request left unknown", contain_addr));
      if (found >= 0) contain_q.delete(found);
      n_contain++;
    end

    // Gather closes: only for an absorbing entry whose snoop command has reached the
    // snoop engine and whose result has not been delivered before this cycle
    if (close_valid) begin
      id = trk_owner[close_owner];
      expect_true(
          id >= 0 && (reqs[id].absorbed || reqs[id].may_expire) && reqs[id].snp_pushed &&
                  !reqs[id].snp_closed && (!reqs[id].snp_done_sent || reqs[id].snp_done_cyc >= cyc - 2),
          $sformatf("gather close for entry %0d, request %0d", close_owner, id));
      if (id >= 0) begin
        reqs[id].snp_closed = 1'b1;
        n_closed++;
        for (int k = snp_q.size() - 1; k >= 0; k--) begin
          if (snp_q[k].done.owner == close_owner) snp_q.delete(k);
        end
      end
    end

    // Outcome taken this cycle
    if (out_valid) begin
      apply_outcome(out);
      if (reqs[trk_owner[out.trk]].absorb_deferred) begin
        reqs[trk_owner[out.trk]].absorb_deferred = 1'b0;
        absorb(trk_owner[out.trk]);
      end
    end

    // Passes accepted this cycle
    if (pres_valid && pres_ready) begin
      id = check_pass(pres);
      if (id >= 0) take_pass(id, pres);
    end
    if (preq_valid && preq_ready) begin
      id = check_pass(preq);
      if (id >= 0) take_pass(id, preq);
    end

    // Outbound RSP
    if (irsp_valid && !irsp_ready && txrsp_valid && txrsp_ready &&
        !(txrsp.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT})) begin
      irsp_wait_entries++;
      expect_true(irsp_wait_entries <= 1, "ingress response passed over twice");
    end
    if (irsp_valid && irsp_ready) begin
      irsp_expect.push_back(irsp);
      n_ingress++;
      irsp_wait_entries = 0;
      void'(irsp_q.pop_front());
    end
    if (txrsp_valid && txrsp_ready) begin
      expect_true(txrsp.src_id == HOME_ID, "RSP source ID");
      if (txrsp.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT}) begin
        ingress_rsp_t e;
        expect_true(irsp_expect.size() > 0, "ingress response that ingress did not send");
        if (irsp_expect.size() > 0) begin
          e = irsp_expect.pop_front();
          expect_true(
              txrsp.opcode == e.opcode && txrsp.tgt_id == e.tgt_id &&
                      txrsp.txn_id == e.txn_id && txrsp.pcrd_type == e.pcrd_type,
              "ingress response fields or order");
        end
      end else begin
        id = lookup_txn(txrsp.tgt_id, txrsp.txn_id);
        expect_true(id >= 0 && !reqs[id].done, $sformatf(
                    "response %s to no request", txrsp.opcode.name()));
        if (id >= 0) begin
          bind_trk(id, int'(txrsp.dbid));
          expect_true(txrsp.qos == reqs[id].a.qos, "response QoS");
          if (reqs[id].dbid_exp && !reqs[id].dbid_seen) begin
            expect_true(
                txrsp.opcode == reqs[id].dbid_op && txrsp.resp_err == reqs[id].dbid_err, $sformatf(
                "request %0d DBID response %s %s", id, txrsp.opcode.name(), txrsp.resp_err.name()));
            reqs[id].dbid_seen = 1'b1;
            send_wdata(id, int'(txrsp.dbid));
            if (txrsp.opcode == RSP_COMP_DBID_RESP) completion_seen(id);
          end else if (reqs[id].early_exp && !reqs[id].early_seen) begin
            expect_true(
                txrsp.opcode == RSP_COMP && txrsp.resp == reqs[id].early_resp &&
                            txrsp.resp_err == reqs[id].early_err,
                $sformatf(
                "request %0d early Comp %s resp %0d %s",
                id,
                txrsp.opcode.name(),
                txrsp.resp,
                txrsp.resp_err.name()
                ));
            reqs[id].early_seen = 1'b1;
            reqs[id].comp_cyc   = cyc;
            completion_seen(id);
          end else begin
            expect_true(
                txrsp.opcode == RSP_COMP && reqs[id].then_act == THEN_COMP &&
                        !reqs[id].comp_seen && (!reqs[id].snp_exp || reqs[id].snp_got) &&
                        (!reqs[id].mem_exp || reqs[id].mem_got) &&
                        (!reqs[id].wd_exp || reqs[id].wd_got || reqs[id].single_beat),
                $sformatf("request %0d unexpected %s", id, txrsp.opcode.name()));
            expect_true(!reqs[id].single_beat || reqs[id].dbid_seen, $sformatf(
                        "request %0d Comp ahead of its DBIDResp", id));
            expect_true(txrsp.resp == reqs[id].resp && txrsp.resp_err == reqs[id].resp_err,
                        $sformatf("request %0d Comp fields", id));
            reqs[id].comp_seen = 1'b1;
            reqs[id].comp_cyc  = cyc;
            if (reqs[id].has_operand && !reqs[id].absorbed) held_at_done[reqs[id].operand] = id;
            completion_seen(id);
          end
          update_done(id);
        end
      end
    end

    // CompData sends
    if (send_valid && send_ready) begin
      if (send.tgt_id >= STASH_BASE && send.tgt_id < STASH_BASE + 16) begin
        id = (int'(send.dbid) < N) ? trk_owner[send.dbid] : -1;
        expect_true(
            id >= 0 && reqs[id].to_stash && send.tgt_id == reqs[id].a.stash_nid &&
                send.txn_id == send.dbid,
            $sformatf(
            "CompData to stash target %h with TxnID %h and DBID %h",
            send.tgt_id,
            send.txn_id,
            send.dbid
            ));
      end else begin
        id = lookup_txn(send.tgt_id, send.txn_id);
        expect_true(id < 0 || !reqs[id].to_stash, $sformatf(
                    "request %0d CompData to the requester, not to the stash target", id));
      end
      expect_true(id >= 0 && !reqs[id].done, "CompData to no request");
      if (id >= 0) begin
        bind_trk(id, int'(send.dbid));
        expect_true(
            int'(send.tag) == reqs[id].trk && send.opcode == DAT_COMP_DATA && !send.use_line_be,
            $sformatf("request %0d send fields", id));
        expect_true(
            reqs[id].then_act == THEN_COMPDATA && !reqs[id].cdata_sent &&
                    (!reqs[id].mem_exp || reqs[id].mem_got) &&
                    (!reqs[id].snp_exp || reqs[id].snp_got) &&
                    (!reqs[id].wd_exp || reqs[id].wd_got),
            $sformatf("request %0d CompData before it was due", id));
        expect_true(send.resp == reqs[id].resp && send.resp_err == reqs[id].resp_err, $sformatf(
                    "request %0d CompData resp", id));
        expect_true(reqs[id].slc_out == 0 || reqs[id].err_flow, $sformatf(
                    "request %0d CompData with %0d SLC accesses unreported", id, reqs[id].slc_out));
        reqs[id].cdata_cyc = cyc;
        if (reqs[id].err_flow) begin
          expect_true(send.zero && !send.release_line, "error CompData must be zeros");
        end else begin
          if (reqs[id].has_operand) begin
            expect_true(!send.zero && send.release_line && int'(send.line) == reqs[id].operand,
                        $sformatf("request %0d CompData from the operand line", id));
            reqs[id].has_operand = 1'b0;
            reqs[id].cdata_line  = reqs[id].operand;
          end else begin
            expect_true(
                !send.zero && send.release_line && reqs[id].has_line &&
                        int'(send.line) == reqs[id].line,
                $sformatf("request %0d CompData line", id));
            reqs[id].has_line   = 1'b0;
            reqs[id].cdata_line = reqs[id].line;
          end
        end
        reqs[id].cdata_sent = 1'b1;
        sdone_q.push_back('{due: cyc + rand_range(2, 12), tag: send.tag});
      end
    end

    // An absorbing entry gives its line back once its completion has left
    foreach (active[i]) absorbed_line_check(active[i]);

    // Retire and line frees
    if (retire_valid) begin
      retires_by_class[retire_class]++;
      live_entries--;
      expect_true(retires_by_class[retire_class] <= done_by_class[retire_class], $sformatf(
                  "class %0d retired before its request finished", retire_class));
    end
    if (free_valid) begin
      expect_true(held_at_done.exists(int'(free_line)), $sformatf(
                  "free of line %0d that no finished request held", free_line));
      if (held_at_done.exists(int'(free_line))) begin
        id = held_at_done[int'(free_line)];
        if (reqs[id].has_operand && reqs[id].operand == int'(free_line)) begin
          reqs[id].has_operand = 1'b0;
        end else if (reqs[id].line_dropping) begin
          reqs[id].has_line = 1'b0;
          n_line_drop++;
        end
        held_at_done.delete(int'(free_line));
        free_line_later(int'(free_line), 1);
      end
    end

    // Protocol errors: one per stray CompAck, in order
    if (proto_valid) begin
      rsp_flit_t f;
      expect_true(stray_expect.size() > 0, "protocol error with no stray CompAck");
      if (stray_expect.size() > 0) begin
        f = stray_expect.pop_front();
        n_stray++;
        expect_true(
            proto.sev == ERR_SEV_UNCORR && proto.info[31:28] == 4'h3 &&
                    proto.info[27:24] == RSP_COMP_ACK && proto.info[22:16] == f.src_id &&
                    proto.info[15:8] == f.txn_id,
            $sformatf(
            "protocol error record %h for a CompAck from %h with TxnID %h",
            proto.info,
            f.src_id,
            f.txn_id
            ));
      end
    end
    expect_true(stray_expect.size() <= 1, "stray CompAck not logged");

    // Inputs delivered this cycle
    if (alloc_valid) begin
      live_entries++;
      allocs_by_class[alloc.qos_class]++;
    end
    // Count the write beats of the error flow, which ends on its number of beats
    // whatever the last flag says
    wd_hit = 1'b0;
    if (dat_evt_valid && dat_evt.owner < owner_t'(N)) begin
      id = trk_owner[dat_evt.owner];
      if (id >= 0 && dat_evt.opcode != DAT_COMP_DATA && reqs[id].err_flow) begin
        reqs[id].wd_beats++;
        wd_hit = (reqs[id].wd_beats == (reqs[id].single_beat ? 1 : 2));
      end else begin
        wd_hit = dat_evt.last;
      end
    end
    if (wd_hit) begin
      if (dat_evt.opcode == DAT_COMP_DATA) begin
        reqs[id].mem_got = 1'b1;
        memrd_free_due   = cyc + 1;
      end else begin
        reqs[id].wd_got   = 1'b1;
        reqs[id].wd_since = 1'b1;
        reqs[id].wd_res   = '{resp: dat_evt.resp, resp_err: dat_evt.resp_err};
      end
      event_check(id);
      update_done(id);
    end
    if (monitor_valid && monitor.op == MONITOR_EXCL_STORE) begin
      id = trk_owner[monitor.trk];
      reqs[id].mon_got = 1'b1;
      reqs[id].mon_seen = 1'b1;
      reqs[id].mon_exok = monitor.exok;
      event_check(id);
      update_done(id);
    end
    if (alu_done_valid) begin
      id = trk_owner[alu_done.trk];
      reqs[id].alu_got = 1'b1;
      reqs[id].alu_seen = 1'b1;
      reqs[id].alu_derr = alu_done.derr;
      reqs[id].alu_malformed = alu_done.malformed;
      event_check(id);
      update_done(id);
    end
    if (snp_done_valid && snp_done.owner < owner_t'(N)) begin
      id = trk_owner[snp_done.owner];
      reqs[id].snp_got = 1'b1;
      reqs[id].snp_since = 1'b1;
      reqs[id].snp_res = snp_done.result;
      if (!reqs[id].absorbed && dirty_snoop(snp_done.result)) reqs[id].owed = 1'b1;

      // Expect no direct transfer once the owner has answered without forwarding
      if (!snp_done.result.fwded && !reqs[id].absorbed) reqs[id].direct = 1'b0;
      event_check(id);
      update_done(id);
    end
    if (slc_done_valid && slc_done.trk_valid) begin
      id = trk_owner[slc_done.trk];
      expect_true(id >= 0 && reqs[id].slc_out > 0, $sformatf(
                  "SLC done for entry %0d, which waits for none", slc_done.trk));
      if (id >= 0) begin
        reqs[id].slc_out--;
        reqs[id].slc_last_cyc = cyc;
        update_done(id);
      end
    end
    if (send_done_valid) begin
      id = trk_owner[send_done_tag];
      reqs[id].cdata_done = 1'b1;
      if (!reqs[id].err_flow) free_line_later(reqs[id].cdata_line, rand_range(1, 4));
      if (reqs[id].to_stash) begin
        if (!reqs[id].stash_ack_manual) send_stash_ack(id, cyc + rand_range(1, 12));
      end else begin
        completion_seen(id);
      end
      update_done(id);
    end
    if (rsp_valid && rsp.opcode == RSP_COMP_ACK) begin
      id = (int'(rsp.txn_id) < N) ? trk_owner[rsp.txn_id] : -1;
      if (id >= 0 && !reqs[id].done && reqs[id].need_ack && !reqs[id].ack_sent &&
          rsp.src_id == reqs[id].a.src_id) begin
        n_ack++;
        reqs[id].ack_sent = 1'b1;
        update_done(id);
      end else if (id >= 0 && !reqs[id].done && reqs[id].stash_ack_need &&
                   !reqs[id].stash_ack_sent && cyc >= reqs[id].stash_ack_from &&
                   rsp.src_id == reqs[id].a.stash_nid) begin
        n_stash_ack++;
        reqs[id].stash_ack_sent = 1'b1;
        update_done(id);
      end else begin
        stray_expect.push_back(rsp);
      end
    end
    if (db_freed) begin
      while (db_returning.size() > 0) begin
        db_pool.push_back(db_returning.pop_front());
        avail[LACK_DB]++;
      end
    end
    if (memrd_freed) avail[LACK_MEMRD]++;
    if (memwr_freed) avail[LACK_MEMWR]++;
    for (int v = 0; v < VB_ENTRIES; v++) begin
      if (vb_freed[v]) begin
        avail[LACK_VB]++;
        vb_live[v] = 1'b0;
      end
    end

    cyc++;

    // Drive the next cycle
    alloc_valid <= 1'b0;
    if (alloc_q.size() > 0 && alloc_q[0].due <= cyc && live_entries < N) begin
      alloc_item_t item;
      item = alloc_q.pop_front();
      alloc_valid <= 1'b1;
      alloc <= item.a;
      reqs[item.id].alloc_cyc = cyc;
      reqs[item.id].owed = dirty_copy_back(item.id);
      if (item.a.err != REQ_ERR_NONE || line_absorbed(line_of(item.a.addr))) begin
        if (item.a.err == REQ_ERR_NONE) n_converted++;
        start_error(item.id, item.a.err == REQ_ERR_NONE);
      end
    end
    absorb_clear <= clear_pending;
    clear_pending = 1'b0;
    contain_ready <= coin(p_contain_ready);

    out_valid <= out_pipe.exists(cyc);
    if (out_pipe.exists(cyc)) begin
      out <= out_pipe[cyc];
      out_pipe.delete(cyc);
    end else begin
      out <= '0;
    end

    dat_evt_valid <= 1'b0;
    driven = 1'b0;
    foreach (dat_q[k]) begin
      if (dat_q[k].due <= cyc) begin
        dat_evt_valid <= 1'b1;
        dat_evt <= dat_q[k].evt;
        dat_q.delete(k);
        driven = 1'b1;
        break;
      end
    end
    if (!driven && coin(p_noise)) begin
      dat_evt_valid <= 1'b1;
      dat_evt <= '{
          owner: owner_t'(N + $urandom_range(7)),
          opcode: DAT_SNP_RESP_DATA,
          last: 1'b1,
          default: '0
      };
    end

    snp_cmd_valid <= 1'b0;
    foreach (snp_cmd_q[k]) begin
      if (snp_cmd_q[k].due <= cyc) begin
        id = trk_owner[snp_cmd_q[k].done.owner];
        snp_cmd_valid <= 1'b1;
        snp_cmd_owner <= snp_cmd_q[k].done.owner;
        reqs[id].snp_pushed = 1'b1;
        reqs[id].snp_done_sent = 1'b0;
        if (snp_cmd_q[k].done_delay >= 0) begin
          snp_q.push_back('{due: cyc + snp_cmd_q[k].done_delay, done: snp_cmd_q[k].done});
        end
        snp_cmd_q.delete(k);
        break;
      end
    end

    snp_done_valid <= 1'b0;
    foreach (snp_q[k]) begin
      if (snp_q[k].due <= cyc) begin
        snp_done_valid <= 1'b1;
        snp_done <= snp_q[k].done;
        id = trk_owner[snp_q[k].done.owner];
        reqs[id].snp_done_sent = 1'b1;
        reqs[id].snp_done_cyc = cyc;
        snp_q.delete(k);
        break;
      end
    end

    slc_done_valid <= 1'b0;
    driven = 1'b0;
    foreach (slc_q[k]) begin
      if (slc_q[k].due <= cyc) begin
        slc_done_valid <= 1'b1;
        slc_done <= slc_q[k].done;
        slc_q.delete(k);
        driven = 1'b1;
        break;
      end
    end
    if (!driven && coin(p_noise)) begin
      slc_ddone_t d;
      d = slc_ddone_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      d.trk_valid = 1'b0;
      slc_done_valid <= 1'b1;
      slc_done <= d;
    end

    rsp_valid <= 1'b0;
    driven = 1'b0;
    foreach (rsp_q[k]) begin
      if (rsp_q[k].due <= cyc) begin
        rsp_valid <= 1'b1;
        rsp <= rsp_q[k].flit;
        rsp_q.delete(k);
        driven = 1'b1;
        break;
      end
    end
    if (!driven && coin(p_noise)) begin
      rsp_flit_t f;
      f = '0;
      f.opcode = RSP_SNP_RESP;
      f.txn_id = txn_id_t'($urandom_range(N - 1));
      if (coin(20)) begin
        f.opcode = RSP_COMP_ACK;
        f.src_id = node_id_t'($urandom_range(127));
        f.txn_id = txn_id_t'($urandom_range(255));

        // Keep a stray CompAck off entries whose request has not yet shown its entry,
        // because one from the same requester would be taken as its CompAck
        foreach (active[i]) begin
          if (reqs[active[i]].trk < 0 && reqs[active[i]].a.src_id == f.src_id) begin
            f.txn_id = txn_id_t'(N + $urandom_range(255 - N));
          end
        end
      end
      rsp_valid <= 1'b1;
      rsp <= f;
    end

    monitor_valid <= 1'b0;
    driven = 1'b0;
    foreach (mon_q[k]) begin
      if (mon_q[k].due <= cyc) begin
        monitor_valid <= 1'b1;
        monitor <= mon_q[k].rsp;
        mon_q.delete(k);
        driven = 1'b1;
        break;
      end
    end
    if (!driven && coin(p_noise)) begin
      monitor_rsp_t m;
      m.op   = coin(50) ? MONITOR_EXCL_READ : MONITOR_CLEAR;
      m.trk  = trk_id_t'($urandom_range(N - 1));
      m.exok = coin(50);
      monitor_valid <= 1'b1;
      monitor <= m;
    end

    alu_done_valid <= 1'b0;
    foreach (alu_q[k]) begin
      if (alu_q[k].due <= cyc) begin
        alu_done_valid <= 1'b1;
        alu_done <= alu_q[k].done;
        alu_q.delete(k);
        break;
      end
    end

    send_done_valid <= 1'b0;
    foreach (sdone_q[k]) begin
      if (sdone_q[k].due <= cyc) begin
        send_done_valid <= 1'b1;
        send_done_tag   <= sdone_q[k].tag;
        sdone_q.delete(k);
        break;
      end
    end

    // Freed pulses; several frees in one cycle make one pulse
    db_freed <= 1'b0;
    if (db_hold_until <= cyc) begin
      int returned;
      returned = 0;
      for (int k = db_free_q.size() - 1; k >= 0; k--) begin
        if (db_free_q[k].due <= cyc) begin
          db_returning.push_back(db_free_q[k].line);
          db_free_q.delete(k);
          db_freed <= 1'b1;
          returned++;
        end
      end
      if (returned > 1) n_merged_free++;
    end
    memrd_freed <= (memrd_free_due == cyc);
    memwr_freed <= 1'b0;
    if (memwr_free_q.size() > 0 && memwr_free_q[0] <= cyc) begin
      memwr_freed <= 1'b1;
      void'(memwr_free_q.pop_front());
    end
    vb_freed <= '0;
    for (int v = 0; v < VB_ENTRIES; v++) begin
      if (vb_live[v] && vb_born[v] == cyc) begin
        vb_valid[v] <= 1'b1;
        vb_addr[v]  <= vbm_addr[v];
      end
      if (vb_live[v] && vb_dies[v] == cyc) begin
        vb_freed[v] <= 1'b1;
      end
      if (vb_dies[v] == cyc - 1) begin
        vb_valid[v] <= 1'b0;
      end
    end

    // Forget requests that finished long ago
    while (active.size() > 0 && reqs[active[0]].done && !reqs[active[0]].absorbed_live &&
           cyc > reqs[active[0]].done_cyc + LOCK_SLACK) begin
      void'(active.pop_front());
    end

    // Ingress responses, held until taken
    if (coin(p_irsp) && irsp_q.size() < 4) begin
      ingress_rsp_t m;
      m.opcode = coin(50) ? RSP_RETRY_ACK : RSP_PCRD_GRANT;
      m.tgt_id = node_id_t'($urandom_range(NUM_RN - 1));
      m.txn_id = txn_id_t'($urandom_range(255));
      m.pcrd_type = qos_class_t'($urandom_range(3));
      irsp_q.push_back(m);
    end
    irsp_valid <= (irsp_q.size() > 0);
    if (irsp_q.size() > 0) irsp <= irsp_q[0];

    // Ready of the models
    pres_ready   <= coin(p_pres_ready);
    preq_ready   <= coin(p_preq_ready);
    txrsp_ready  <= coin(p_txrsp_ready);
    send_ready   <= coin(p_send_ready);

    // Lock lookups
    lock_sf_set  <= 12'($urandom_range(4095));
    lock_slc_set <= 11'($urandom_range(2047));
    if (coin(80)) begin
      int pick;
      pick = $urandom_range(LINES - 1);
      lock_sf_set  <= lines[pick][11:0];
      lock_slc_set <= lines[pick][10:0];
    end

    // Hang detection
    if (cyc - last_progress > HANG_LIMIT) begin
      foreach (active[i]) begin
        int k;
        k = active[i];
        if (!reqs[k].done && reqs[k].alloc_cyc >= 0) begin
          $display(
              "tb_tracker: stuck request %0d entry %0d op %s started %0d pass %0d/%0d %s lacked %b since %0d, free %0d %0d %0d %0d",
              k, reqs[k].trk, reqs[k].a.opcode.name(), reqs[k].started, reqs[k].expect_pass,
              reqs[k].inflight, reqs[k].next_kind.name(), reqs[k].lacked, reqs[k].wait_start,
              avail[0], avail[1], avail[2], avail[3]);
        end
      end
      $fatal(1, "tb_tracker: no progress for %0d cycles in %s", HANG_LIMIT, phase_name);
    end
  endtask

  // Pull pulses that were driven for one cycle back to zero inside step
  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  // Wait until every queued request has finished and the tracker is idle
  task automatic drain(input string what);
    int start;
    int saved_irsp;
    int saved_noise;
    start = cyc;
    while (alloc_q.size() > 0 || !all_done()) step();

    // Let ingress responses and stray messages stop so that the tracker can go idle.
    // A stray CompAck is logged a cycle later, which the idle check would see.
    saved_irsp = p_irsp;
    saved_noise = p_noise;
    p_irsp = 0;
    p_noise = 0;
    while (irsp_q.size() > 0 || irsp_valid) step();
    while (!idle || held_at_done.size() > 0) step();
    run(40);
    for (int c = 0; c < 4; c++) begin
      expect_true(allocs_by_class[c] == retires_by_class[c] + absorbed_by_class[c], $sformatf(
                  "class %0d: %0d allocations, %0d retirements, %0d absorbed",
                  c,
                  allocs_by_class[c],
                  retires_by_class[c],
                  absorbed_by_class[c]
                  ));
    end
    expect_true(idle && held_at_done.size() == 0, "tracker idle with every line returned");
    expect_true(contain_q.size() == 0, $sformatf(
                "%0d containment passes not taken when idle", contain_q.size()));
    expect_true(resv == '0, "no reservation left when idle");
    expect_true(
        avail[LACK_DB] + absorbed_lines() == db_pool_size &&
                    db_pool.size() + absorbed_lines() == db_pool_size,
        $sformatf(
        "data-buffer lines returned: %0d of %0d, %0d held by absorbed requests",
        db_pool.size(),
        db_pool_size,
        absorbed_lines()
        ));
    p_irsp  = saved_irsp;
    p_noise = saved_noise;
    $display("tb_tracker: %s done at cycle %0d (%0d cycles), %0d checks, %0d errors", what, cyc,
             cyc - start, checks, errors);
  endtask

  function automatic int absorbed_lines();
    int count;
    count = 0;
    foreach (active[i]) begin
      if (reqs[active[i]].absorbed_live && reqs[active[i]].has_line) count++;
    end
    return count;
  endfunction

  // Clear every absorbed request: each entry retires and frees its line
  task automatic clear_absorbed();
    clear_pending = 1'b1;
    foreach (active[i]) begin
      int k;
      k = active[i];
      if (reqs[k].absorbed_live) begin
        reqs[k].absorbed_live = 1'b0;
        reqs[k].done_cyc = cyc;
        absorbed_by_class[reqs[k].a.qos_class]--;
        if (reqs[k].has_line && !reqs[k].line_dropping) held_at_done[reqs[k].line] = k;
      end
    end
    step();
  endtask

  function automatic bit all_done();
    foreach (active[i]) begin
      if (!reqs[active[i]].done) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Set the model's resources for a phase
  function automatic void set_pools(input int db, input int memrd, input int memwr, input int vb);
    db_pool.delete();
    for (int l = 0; l < db; l++) db_pool.push_back(l);
    db_pool_size = db;
    avail[LACK_DB] = db;
    avail[LACK_MEMRD] = memrd;
    avail[LACK_MEMWR] = memwr;
    avail[LACK_VB] = vb;
  endfunction

  function automatic void set_ready(input int pass_ready, input int out_ready);
    p_pres_ready  = pass_ready;
    p_preq_ready  = pass_ready;
    p_txrsp_ready = out_ready;
    p_send_ready  = out_ready;
  endfunction

  // Queue a request with a chosen plan
  function automatic int add(input int line_idx, input req_op_e op, input int plan, input int due);
    int id;
    id = queue_req(make_req(line_idx, op, REQ_ERR_NONE), due);
    reqs[id].plan = plan;
    return id;
  endfunction

  function automatic int random_plan(input int kind);
    case (kind)
      KIND_READ: return coin(50) ? PLAN_MEM : PLAN_SNOOP;
      KIND_WRITE: return coin(75) ? PLAN_WR_COMP_DBID : PLAN_WR_DBID;
      default: return coin(50) ? PLAN_COMP : PLAN_SNOOP_COMP;
    endcase
  endfunction

  // Queue a StashOnce or a WriteUnique*Stash
  function automatic int add_stash(input int line_idx, input int due);
    req_op_e ops[4];
    int pick;
    ops = '{
        REQ_STASH_ONCE_UNIQUE,
        REQ_STASH_ONCE_SHARED,
        REQ_WRITE_UNIQUE_FULL_STASH,
        REQ_WRITE_UNIQUE_PTL_STASH
    };
    pick = $urandom_range(3);
    return add(line_idx, ops[pick], (pick < 2) ? PLAN_STASH_ONCE : PLAN_STASH_WRITE, due);
  endfunction

  function automatic int add_random(input int line_idx, input int due);
    int kind;
    int id;
    kind = $urandom_range(2);
    id = add(line_idx, random_op(kind), 0, due);
    reqs[id].plan = random_plan(kind);
    return id;
  endfunction

  // Basic flows, one at a time
  task automatic test_basic();
    int id;
    phase_name = "basic flows";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    id = add(0, REQ_READ_SHARED, PLAN_MEM, cyc);
    drain("read from memory");
    expect_true(reqs[id].first_pass_cyc == reqs[id].alloc_cyc + 1, $sformatf(
                "request pass %0d cycles after allocation, budget 1",
                reqs[id].first_pass_cyc - reqs[id].alloc_cyc
                ));
    id = add(1, REQ_READ_UNIQUE, PLAN_SNOOP, cyc);
    drain("read after a snoop");
    id = add(2, REQ_WRITE_BACK_FULL, PLAN_WR_COMP_DBID, cyc);
    drain("copy-back");
    id = add(3, REQ_WRITE_UNIQUE_PTL, PLAN_WR_DBID, cyc);
    drain("write with DBIDResp and Comp");
    id = add(4, REQ_CLEAN_UNIQUE, PLAN_COMP, cyc);
    id = add(5, REQ_MAKE_INVALID, PLAN_SNOOP_COMP, cyc);
    drain("dataless requests");
  endtask

  // Allocation: fill every entry, with DBIDs checked against live requests
  task automatic test_alloc();
    int id;
    phase_name = "allocation";
    $display("tb_tracker: %s", phase_name);
    set_ready(60, 60);
    for (int k = 0; k < 3 * N; k++) begin
      id = add_random(k % LINES, cyc);
    end
    drain("allocation of 192 requests");
  endtask

  // Same-line chains: requests to one line run one after another in order
  task automatic test_chain();
    int id;
    phase_name = "same-line chain";
    $display("tb_tracker: %s", phase_name);
    set_ready(90, 70);
    for (int k = 0; k < 8; k++) begin
      id = add_random(6, cyc);
    end
    for (int k = 0; k < 16; k++) begin
      id = add_random(7 + (k % 2), cyc + k);
    end
    drain("chains on three lines");
  endtask

  // Chain wake-up when the tail retires in the cycle of a new compare
  task automatic test_chain_race();
    int a;
    int b;
    int c;
    int t0;
    phase_name = "chain race";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    for (int offset = -3; offset <= 6; offset++) begin
      for (int third = 0; third < 2; third++) begin
        a = add(9, REQ_READ_SHARED, PLAN_MEM, cyc);
        reqs[a].ack_manual = 1'b1;
        while (!reqs[a].cdata_done) step();
        run(5);
        t0 = cyc + 10;
        send_ack(a, t0);
        b = add(9, REQ_READ_CLEAN, PLAN_MEM, t0 + offset);
        if (third != 0) c = add(9, REQ_READ_ONCE, PLAN_COMP, t0 + offset + 1);
        drain($sformatf("CompAck at %0d, allocation at offset %0d, third %0d", t0, offset, third));
      end
    end
  endtask

  // Victim-buffer compare at allocation and vb_wait outcomes
  task automatic test_victim();
    int id;
    int v;
    phase_name = "victim wait";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    p_vb_race = 0;

    // A victim live at allocation holds the request back
    v = make_victim(10, 80);
    run(3);
    id = add(10, REQ_READ_SHARED, PLAN_MEM, cyc);
    run(40);
    expect_true(!reqs[id].started, "request passed while its line was a live victim");
    drain("request behind a victim");

    // A victim made after allocation cancels the pass
    id = add(11, REQ_READ_UNIQUE, PLAN_MEM, cyc);
    run(1);
    v = make_victim(11, 30);
    drain("vb_wait on a request pass");

    // A result pass meets a victim
    id = add(10, REQ_READ_SHARED, PLAN_SNOOP, cyc);
    while (!reqs[id].effective_seen) step();
    v = make_victim(10, 60);
    drain("vb_wait on a result pass");

    // Victims freed while the cancelled pass is still in the pipe
    p_vb_race = 100;
    for (int k = 0; k < 12; k++) begin
      id = add(k % 2 ? 10 : 11, REQ_READ_SHARED, PLAN_SNOOP, cyc);
      while (!reqs[id].effective_seen) step();
      v = make_victim(k % 2 ? 10 : 11, 100);
      drain($sformatf("victim freed near the outcome, case %0d", k));
    end
    p_vb_race = 0;
  endtask

  // Replays: resources run out, and the oldest waiter claims each freed one
  task automatic test_replay();
    int id;
    phase_name = "replay";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    set_pools(2, 2, 1, 1);
    for (int k = 0; k < 12; k++) begin
      id = add(k % LINES, REQ_READ_SHARED, PLAN_MEM, cyc + k);
      reqs[id].want_victim = (k % 3 == 0);
    end
    for (int k = 0; k < 8; k++) begin
      id = add(k % LINES, REQ_WRITE_UNIQUE_FULL, PLAN_WR_COMP_DBID, cyc + 20);
    end
    drain("replays with small pools");
    set_pools(40, 32, 16, 8);
  endtask

  // Two lines freed in one pulse: the first waiter keeps its line, the next must not wait for it
  task automatic test_merged_free();
    int a;
    int b;
    int c;
    int d;
    int release_cyc;
    phase_name = "merged free";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    set_pools(2, 32, 16, 8);
    db_hold_until = 1 << 30;
    a = add(0, REQ_READ_ONCE, PLAN_MEM, cyc);
    b = add(3, REQ_READ_ONCE, PLAN_MEM, cyc);
    while (!(reqs[a].done && reqs[b].done)) step();
    c = add(5, REQ_READ_ONCE, PLAN_MEM, cyc);
    reqs[c].stall_mem = 1'b1;
    d = add(6, REQ_READ_ONCE, PLAN_MEM, cyc + 1);
    while (!(reqs[c].waiting && reqs[d].waiting)) step();
    run(20);
    release_cyc   = cyc;
    db_hold_until = cyc;
    while (!reqs[d].done) step();
    expect_true(
        cyc - release_cyc < 200, $sformatf(
        "second waiter took %0d cycles after two lines were freed together", cyc - release_cyc));
    drain("two frees in one pulse");
    set_pools(40, 32, 16, 8);
  endtask

  // A line freed while the pass that lacks it is in the pipe must still wake that pass
  task automatic test_lost_free();
    int a;
    int b;
    int t;
    phase_name = "free during a pass";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    for (int offset = 0; offset <= 7; offset++) begin
      set_pools(1, 32, 16, 8);
      db_hold_until = 1 << 30;
      a = add(0, REQ_READ_ONCE, PLAN_MEM, cyc);
      while (!reqs[a].done) step();
      run(10);
      t = cyc + 5;
      b = add(3, REQ_READ_ONCE, PLAN_MEM, t);
      db_hold_until = t + offset;
      while (!reqs[b].done) step();
      expect_true(cyc - t < 300, $sformatf(
                  "free at allocation + %0d: request waited %0d cycles", offset, cyc - t));
      drain($sformatf("line freed %0d cycles after allocation", offset));
    end
    set_pools(40, 32, 16, 8);
  endtask

  // A replay hands its turn on without taking the resource while requests that the
  // reserve refused are still in the pipe, and no free follows. They must still be
  // woken. The replay of the first waiter finds it needs no victim entry any more,
  // as when a way of its set has freed.
  task automatic test_reserve_refused();
    int x;
    int a;
    int c;
    int d;
    int death;
    phase_name = "refused by the reserve";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    for (int offset = 0; offset <= 12; offset++) begin
      int start;
      bit vb_busy;

      // Let the victim entries of the last round free first, so that one stays
      do begin
        vb_busy = 1'b0;
        for (int v = 0; v < VB_ENTRIES; v++) vb_busy |= vb_live[v];
        step();
      end while (vb_busy);
      run(5);
      set_pools(40, 32, 16, 1);
      x = add(0, REQ_READ_ONCE, PLAN_SLC_HIT, cyc);
      reqs[x].want_victim = 1'b1;
      a = add(1, REQ_READ_ONCE, PLAN_SLC_HIT, cyc);
      reqs[a].want_victim = 1'b1;
      reqs[a].victim_first_only = 1'b1;
      start = cyc;
      while (!reqs[a].waiting && !reqs[a].done && cyc - start < 300) step();
      expect_true(reqs[a].waiting, $sformatf(
                  "round %0d: second request does not wait for a victim entry", offset));
      death = -1;
      for (int v = 0; v < VB_ENTRIES; v++) begin
        if (vb_live[v]) death = vb_dies[v];
      end
      expect_true(death > cyc, "victim entry of the first request still live");
      c = add(2, REQ_READ_ONCE, PLAN_SLC_HIT, death + offset);
      reqs[c].want_victim = 1'b1;
      d = add(3, REQ_READ_ONCE, PLAN_SLC_HIT, death + offset + 1);
      reqs[d].want_victim = 1'b1;
      while (!(reqs[c].done && reqs[d].done)) step();
      expect_true(cyc - death < 400, $sformatf(
                  "requests refused near the turn at offset %0d took %0d cycles", offset,
                  cyc - death));
      drain($sformatf("requests allocated %0d cycles after the free", offset));
    end
    set_pools(40, 32, 16, 8);
  endtask

  // Two replays that each lacked a data-buffer line and a memory read slot must not
  // each keep the turn that the other waits for. The younger one gets the freed line
  // and the older one, whose request pass came later behind its line's chain, the
  // freed read slot, and then no resource frees again.
  task automatic test_crossed_turns();
    int h;
    int v;
    int m;
    int w;
    phase_name = "crossed turns";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    set_pools(1, 1, 16, 8);
    h = add(0, REQ_READ_ONCE, PLAN_SLC_HIT, cyc);
    reqs[h].slc_delay = 300;
    v = add(0, REQ_READ_ONCE, PLAN_MEM, cyc + 1);
    m = add(3, REQ_READ_ONCE, PLAN_DMT, cyc + 2);
    reqs[m].stall_mem = 1'b1;
    w = add(2, REQ_READ_ONCE, PLAN_MEM, cyc + 12);
    while (!reqs[w].waiting) step();
    expect_true(reqs[w].lacked == 4'b0110, $sformatf(
                "younger read lacked %b, expected a line and a read slot", reqs[w].lacked));
    while (!reqs[v].waiting) step();
    expect_true(reqs[v].lacked == 4'b0110, $sformatf(
                "older read lacked %b, expected a line and a read slot", reqs[v].lacked));
    while (!(reqs[v].done && reqs[w].done)) step();
    drain("two replays that lacked two resources");
    set_pools(40, 32, 16, 8);
  endtask

  // Error flow: completions with NDERR and no passes
  task automatic test_error();
    int id;
    phase_name = "error flow";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 80);
    for (int k = 0; k < 24; k++) begin
      id = queue_req(make_req(k % LINES, random_op(k % 3), req_err_e'(1 + k % 3)), cyc);
      reqs[id].plan = PLAN_ERROR;
      n_error++;
    end
    for (int k = 0; k < 12; k++) begin
      id = add_random(k % LINES, cyc + 2);
    end
    drain("error flow mixed with ordinary requests");
  endtask

  // Illegal DVMOps, each ending on its one data beat, mixed with error-flow writes
  // that reuse their entries
  task automatic test_dvm_error();
    int id;
    phase_name = "illegal DVMOp";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 80);
    for (int round = 0; round < 6; round++) begin
      for (int k = 0; k < 8; k++) begin
        id = queue_req(make_req(k % LINES, REQ_DVM_OP, req_err_e'(1 + k % 3)), cyc + k);
        reqs[id].plan = PLAN_ERROR;
        n_error++;
        id = queue_req(make_req(k % LINES, random_op(KIND_WRITE), req_err_e'(1 + (k + 1) % 3)),
                       cyc + k + 1);
        reqs[id].plan = PLAN_ERROR;
        n_error++;
      end
      drain($sformatf("illegal DVMOps, round %0d", round));
    end
  endtask

  // Atomics in the error flow, each ending on its one data beat, mixed with
  // error-flow writes and ordinary requests that reuse their entries
  task automatic test_atomic_error();
    req_op_e atomics[4];
    int id;
    phase_name = "atomic error flow";
    $display("tb_tracker: %s", phase_name);
    atomics = '{REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    set_ready(100, 80);
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 12; k++) begin
        id = queue_req(make_req(k % LINES, atomics[k%4], req_err_e'(1 + (k + round) % 3)), cyc + k);
        reqs[id].plan = PLAN_ERROR;
        n_error++;
        if (k % 3 == 0) begin
          id = queue_req(make_req(k % LINES, random_op(KIND_WRITE), req_err_e'(1 + k % 3)),
                         cyc + k + 1);
          reqs[id].plan = PLAN_ERROR;
          n_error++;
        end else begin
          id = add_random((k + 3) % LINES, cyc + k + 1);
        end
      end
      drain($sformatf("atomics in the error flow, round %0d", round));
    end
  endtask

  // Outbound RSP shared with ingress
  task automatic test_rsp_merge();
    int id;
    phase_name = "RSP merge";
    $display("tb_tracker: %s", phase_name);
    set_ready(80, 50);
    p_irsp = 60;
    for (int k = 0; k < 60; k++) begin
      id = add(
          k % LINES,
          (k % 2) ? REQ_WRITE_BACK_FULL : REQ_CLEAN_SHARED,
          (k % 2) ? PLAN_WR_COMP_DBID : PLAN_COMP,
          cyc + k / 2
      );
    end
    while (alloc_q.size() > 0 || !all_done()) step();
    p_irsp = 0;
    while (irsp_q.size() > 0 || irsp_valid) step();
    drain("responses with ingress traffic");
    expect_true(irsp_expect.size() == 0, "every ingress response sent");
  endtask

  // Watchdog: a stalled read reports once
  task automatic test_watchdog();
    int a;
    int b;
    int c;
    int d;
    int e;
    int reports;
    phase_name = "watchdog";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    cfg.wdog_limit <= 12'd3;
    run(2);

    // A stalled read expires, gets an error CompData and absorbs its line. The two
    // requests chained behind it complete through the error flow.
    a = add(8, REQ_READ_ONCE, PLAN_MEM, cyc);
    reqs[a].stall_mem = 1'b1;
    reqs[a].may_expire = 1'b1;
    run(300);
    b = add(8, REQ_READ_SHARED, PLAN_MEM, cyc);
    c = add(8, REQ_WRITE_UNIQUE_FULL, PLAN_WR_COMP_DBID, cyc + 1);
    d = add(3, REQ_READ_SHARED, PLAN_MEM, cyc + 2);
    while (!reqs[a].absorbed) step();
    expect_true(reqs[b].err_flow && reqs[c].err_flow, "chained requests behind the expired one");
    run(10);

    // A new request to the absorbed line completes at once, another line is served
    e = add(8, REQ_CLEAN_SHARED, PLAN_COMP, cyc);
    d = add(4, REQ_WRITE_BACK_FULL, PLAN_WR_COMP_DBID, cyc);
    drain("stalled read absorbed");
    expect_true(reqs[e].err_flow && reqs[e].done, "new request to an absorbed line");
    expect_true(idle && live_entries == 1, $sformatf(
                "tracker idle with the absorbed entry live: idle %0b, %0d live", idle, live_entries
                ));
    run(50);
    expect_true(live_entries == 1, "absorbed entry stays until the clear");

    // The clear retires it and frees its line, and the line is served again. The
    // clear waits for the late memory data, which would reach a new occupant.
    while (!reqs[a].mem_got) step();
    clear_absorbed();
    drain("absorbed entry cleared");
    expect_true(live_entries == 0, "no entry live after the clear");
    a = add(8, REQ_READ_SHARED, PLAN_MEM, cyc);
    drain("line served after the clear");
    expect_true(!reqs[a].err_flow, "request after the clear takes the normal flow");

    // Writes whose data never comes: one owes its Comp, the other has completed
    a = add(5, REQ_WRITE_UNIQUE_PTL, PLAN_WR_DBID, cyc);
    reqs[a].hold_wdata = 1'b1;
    reqs[a].may_expire = 1'b1;
    b = add(6, REQ_WRITE_BACK_FULL, PLAN_WR_COMP_DBID, cyc);
    reqs[b].hold_wdata = 1'b1;
    reqs[b].may_expire = 1'b1;
    c = add(7, REQ_MAKE_UNIQUE, PLAN_SNOOP_COMP, cyc);
    while (!(reqs[a].absorbed && reqs[b].absorbed)) step();
    drain("writes absorbed");
    expect_true(reqs[a].comp_seen, "error Comp of the write that owed one");
    clear_absorbed();
    drain("absorbed writes cleared");

    // A request chained behind a stalled one may expire in the same tick
    reports = wdog_seen;
    a = add(9, REQ_READ_UNIQUE, PLAN_MEM, cyc);
    reqs[a].stall_mem = 1'b1;
    reqs[a].may_expire = 1'b1;
    b = add(9, REQ_READ_CLEAN, PLAN_MEM, cyc + 1);
    reqs[b].may_expire = 1'b1;
    while (!reqs[a].absorbed) step();
    drain("chained requests expired together");
    while (!reqs[a].mem_got) step();
    clear_absorbed();
    drain("chained absorbed entries cleared");
    expect_true(live_entries == 0, "no entry live after the second clear");

    // A request whose first pass waits at the tag pipe past its limit absorbs only
    // once the outcome has returned, and then completes with an error Comp
    set_ready(0, 100);
    a = add(10, REQ_CLEAN_SHARED, PLAN_COMP, cyc);
    reqs[a].may_expire = 1'b1;
    reqs[a].pass_at_expiry = 1'b1;
    while (!reqs[a].absorb_deferred) step();
    run(20);
    expect_true(!reqs[a].comp_seen && live_entries == 1, "no completion while the pass waits");
    set_ready(100, 100);
    while (!reqs[a].absorbed) step();
    drain("expiry with the pass offered");
    expect_true(reqs[a].comp_seen && reqs[a].resp_err == RESP_ERR_NDERR,
                "error Comp after the outcome");
    clear_absorbed();
    drain("deferred absorbing entry cleared");

    // A replay that got one resource and waits for another expires, and hands the
    // first on to the next waiter, which would otherwise wait past its own limit
    set_pools(2, 1, 16, 8);
    a = add(0, REQ_READ_ONCE, PLAN_MEM, cyc);
    reqs[a].stall_mem = 1'b1;
    reqs[a].may_expire = 1'b1;
    b = add(1, REQ_READ_ONCE, PLAN_SLC_HIT, cyc);
    reqs[b].slc_delay = 300;
    c = add(2, REQ_READ_ONCE, PLAN_MEM, cyc + 2);
    reqs[c].may_expire = 1'b1;
    d = add(3, REQ_READ_ONCE, PLAN_SLC_HIT, cyc + 300);
    while (!(reqs[a].absorbed && reqs[c].absorbed)) step();
    expect_true(!reqs[d].done, "the last waiter still waits when the others expire");
    while (!reqs[d].done) step();
    expect_true(reqs[d].err_flow == 0, "the last waiter takes the handed-on line");
    while (!reqs[a].mem_got) step();
    drain("expiry of a replay holding a turn");
    clear_absorbed();
    drain("absorbed replays cleared");
    set_pools(40, 32, 16, 8);
    $display("tb_tracker: %0d watchdog reports, %0d requests completed behind absorbed lines",
             wdog_seen, n_converted);
    expect_true(wdog_seen >= 7 && n_converted >= 3, "expiry cases reached");
    cfg.wdog_limit <= 12'hfff;
  endtask

  // Absorbing entries close their snoop gathers and give their lines back before
  // the clear, so that the tracker and the resources it holds go idle
  task automatic test_absorb_release();
    int a;
    int b;
    int c;
    int d;
    int closed;
    int dropped;
    phase_name = "absorbing entries release their gathers and lines";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    cfg.wdog_limit <= 12'd3;
    run(2);
    closed = n_closed;
    dropped = n_line_drop;

    // A read whose snoop is never answered, and a write whose data never comes. The
    // three requests are spread over watchdog ticks, so that each report comes
    // before its completion.
    a = add(2, REQ_READ_SHARED, PLAN_SNOOP, cyc);
    reqs[a].stall_snp = 1'b1;
    reqs[a].may_expire = 1'b1;
    b = add(5, REQ_WRITE_UNIQUE_PTL, PLAN_WR_DBID, cyc + 300);
    reqs[b].hold_wdata = 1'b1;
    reqs[b].may_expire = 1'b1;

    // A dataless request whose snoop command is still queued in the tag pipe at
    // expiry. Its gather opens only when the command arrives, and is closed then.
    c = add(3, REQ_MAKE_UNIQUE, PLAN_SNOOP_COMP, cyc + 600);
    reqs[c].stall_snp = 1'b1;
    reqs[c].snp_push_delay = 1300;
    reqs[c].may_expire = 1'b1;
    while (!(reqs[a].absorbed && reqs[b].absorbed && reqs[c].absorbed)) step();
    while (!(reqs[a].snp_closed && reqs[a].cdata_done && reqs[b].done && reqs[c].comp_seen)) step();
    expect_true(reqs[a].cdata_done && reqs[a].err_flow, "error CompData of the read");
    expect_true(reqs[b].comp_seen && reqs[b].resp_err == RESP_ERR_NDERR, "error Comp of the write");
    run(20);
    expect_true(!reqs[c].snp_pushed && !reqs[c].snp_closed && !idle,
                "tracker busy while a snoop command of an absorbing entry is queued");
    while (!reqs[c].snp_pushed) step();
    drain("absorbing entries with no line and no gather");
    expect_true(reqs[c].snp_closed, "gather closed after its command arrived");
    expect_true(live_entries == 3 && absorbed_lines() == 0 && db_pool.size() == db_pool_size,
                $sformatf(
                "%0d entries live, %0d lines held by absorbing entries, %0d of %0d free",
                live_entries,
                absorbed_lines(),
                db_pool.size(),
                db_pool_size
                ));
    expect_true(n_closed - closed == 2 && n_line_drop - dropped == 2, $sformatf(
                "%0d gathers closed and %0d lines freed, expected 2 and 2",
                n_closed - closed,
                n_line_drop - dropped
                ));

    // Late messages for the absorbing entries reach them and change nothing
    reqs[b].hold_wdata = 1'b0;
    send_wdata(b, reqs[b].trk);
    d = add(2, REQ_READ_ONCE, PLAN_MEM, cyc);
    run(30);
    expect_true(reqs[d].err_flow, "request behind the absorbed line");

    // The clear retires all three without a second free, and the lines are served again
    clear_absorbed();
    drain("absorbing entries cleared");
    expect_true(live_entries == 0, "no entry live after the clear");
    a = add(2, REQ_READ_UNIQUE, PLAN_SNOOP, cyc);
    c = add(3, REQ_MAKE_UNIQUE, PLAN_SNOOP_COMP, cyc);
    drain("lines served after the clear");
    expect_true(!reqs[a].err_flow && !reqs[c].err_flow,
                "requests after the clear take the normal flow");
    cfg.wdog_limit <= 12'hfff;
  endtask

  // A CompAck from another node, or for an entry that expects none, is dropped
  task automatic test_stray_ack();
    int a;
    int b;
    int retired;
    trk_alloc_t req;
    rsp_flit_t f;
    phase_name = "stray CompAck";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    a = add(9, REQ_READ_SHARED, PLAN_MEM, cyc);
    reqs[a].ack_manual = 1'b1;
    req = make_req(10, REQ_READ_ONCE, REQ_ERR_NONE);
    req.exp_comp_ack = 1'b0;
    b = queue_req(req, cyc);
    reqs[b].plan = PLAN_MEM;
    reqs[b].stall_mem = 1'b1;
    while (!reqs[a].cdata_done || reqs[b].trk < 0) step();
    run(5);

    // Another node, an entry that expects none, a TxnID past the entries, a free entry
    retired = 0;
    for (int c = 0; c < 4; c++) retired += retires_by_class[c];
    f = '0;
    f.opcode = RSP_COMP_ACK;
    f.tgt_id = HOME_ID;
    f.src_id = reqs[a].a.src_id ^ node_id_t'(1);
    f.txn_id = txn_id_t'(reqs[a].trk);
    rsp_q.push_back('{due: cyc + 1, flit: f});
    f.src_id = reqs[b].a.src_id;
    f.txn_id = txn_id_t'(reqs[b].trk);
    rsp_q.push_back('{due: cyc + 3, flit: f});
    f.txn_id = TXN_VB_BASE | 8'h5;
    rsp_q.push_back('{due: cyc + 4, flit: f});
    for (int t = 0; t < N; t++) begin
      if (t != reqs[a].trk && t != reqs[b].trk) begin
        f.txn_id = txn_id_t'(t);
        break;
      end
    end
    rsp_q.push_back('{due: cyc + 9, flit: f});
    run(30);
    for (int c = 0; c < 4; c++) retired -= retires_by_class[c];
    expect_true(retired == 0 && !reqs[a].done, "stray CompAcks retired no entry");

    // The real CompAck completes the read, and a second one is stray
    send_ack(a, cyc + 1);
    send_ack(a, cyc + 2);
    drain("stray CompAcks ignored");
    expect_true(n_stray >= 5, $sformatf("%0d stray CompAcks logged, expected 5", n_stray));
  endtask

  // SLC accesses: CompData and retirement wait for every access of the entry
  // Direct transfers, exclusive stores and atomics, then expiry after a direct read
  task automatic test_direct();
    req_op_e atomics[4];
    int a;
    int b;
    phase_name = "direct transfers";
    $display("tb_tracker: %s", phase_name);
    set_ready(80, 80);
    p_noise = 10;
    atomics = '{REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    for (int i = 0; i < 24; i++) begin
      void'(add(
          $urandom_range(
              LINES - 1
          ),
          coin(
              50
          ) ? REQ_READ_ONCE : REQ_READ_UNIQUE,
          PLAN_DMT,
          cyc + rand_range(
              0, 60)
      ));
      void'(add($urandom_range(LINES - 1), REQ_READ_SHARED, PLAN_DCT, cyc + rand_range(0, 60)));
      void'(add(
          $urandom_range(LINES - 1), REQ_WRITE_NO_SNP_FULL, PLAN_DWT, cyc + rand_range(0, 60)
      ));
    end
    drain("DMT, DCT and DWT");

    phase_name = "exclusive stores";
    $display("tb_tracker: %s", phase_name);
    for (int i = 0; i < 24; i++) begin
      void'(add(i % 3, REQ_CLEAN_UNIQUE, PLAN_EXCL, cyc + rand_range(0, 40)));
    end
    drain("exclusive stores with the monitor's answer");

    phase_name = "atomics";
    $display("tb_tracker: %s", phase_name);
    for (int i = 0; i < 32; i++) begin
      void'(add($urandom_range(LINES - 1), atomics[i%4], PLAN_ATOMIC, cyc + rand_range(0, 80)));
    end
    drain("atomics with two lines and the compute");
    p_noise = 0;

    // A DMT read and a DCT read whose data never reach the slice expire, and the slice
    // completes neither requester
    phase_name = "expiry after a direct transfer";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    cfg.wdog_limit <= 12'd3;
    run(2);
    a = add(9, REQ_READ_UNIQUE, PLAN_DMT, cyc);
    reqs[a].stall_mem = 1'b1;
    reqs[a].may_expire = 1'b1;
    reqs[a].ack_manual = 1'b1;
    b = add(10, REQ_READ_SHARED, PLAN_DCT, cyc);
    reqs[b].stall_snp = 1'b1;
    reqs[b].may_expire = 1'b1;
    reqs[b].ack_manual = 1'b1;
    while (!(reqs[a].absorbed && reqs[b].absorbed)) step();
    drain("direct reads absorbed");
    expect_true(
        !reqs[a].cdata_sent && !reqs[b].cdata_sent && !reqs[a].comp_seen && !reqs[b].comp_seen,
        "no completion after a direct transfer");
    while (!reqs[a].mem_got) step();
    clear_absorbed();
    drain("direct reads cleared");
    cfg.wdog_limit <= 12'hfff;
    $display("tb_tracker: %0d direct transfers, %0d exclusive stores, %0d atomics", n_direct,
             n_excl, n_atomic);
    expect_true(n_direct >= 48 && n_excl == 24 && n_atomic == 32,
                "direct, exclusive and atomic flows run");
  endtask

  // Tick phase and expiry of the declined forwarding snoop cases
  int decline_base;
  int decline_expiry;

  // One declined forwarding snoop whose answer comes offset cycles from the expiry.
  // Returns whether the answer arrived in the cycle of the absorb.
  task automatic decline_case(input int offset, output bit same_cycle);
    int a;
    int b;
    int due;
    snp_done_t d;
    due = decline_base + 256 * ((cyc - decline_base) / 256 + 1);
    a = add(10, REQ_READ_SHARED, PLAN_DCT, due);
    reqs[a].stall_snp = 1'b1;
    reqs[a].may_expire = 1'b1;
    b = add(2, REQ_READ_SHARED, PLAN_SNOOP, due + 256);
    p_pres_ready = 0;
    while (!reqs[a].snp_pushed) step();
    expect_true(reqs[a].alloc_cyc == due, "declined request allocated at its tick phase");
    d.owner = owner_t'(reqs[a].trk);
    d.result = snp_result_t'({$urandom(), $urandom()});
    d.result.fwded = 1'b0;
    d.result.data_pull = 1'b0;
    snp_q.push_back('{due: reqs[a].alloc_cyc + decline_expiry + offset, done: d});
    while (!reqs[a].absorbed) step();
    p_pres_ready = 100;
    drain($sformatf("declined forwarding snoop, answer %0d cycles from the expiry", offset));
    if (offset <= 0) begin
      expect_true(reqs[a].cdata_done && reqs[a].resp_err == RESP_ERR_NDERR, $sformatf(
                  "error CompData after the owner declined, offset %0d", offset));
    end else begin
      expect_true(!reqs[a].cdata_sent, "no completion once the expiry came first");
    end
    same_cycle = reqs[a].snp_done_sent && reqs[a].snp_done_cyc == reqs[a].wdog_cyc - 1;
    clear_absorbed();
    drain("declined forwarding snoop cleared");
  endtask

  // Cases that an expiry sweep moves across the expiry
  typedef enum {
    SWEEP_SNOOP_DATA,  // owner data arrives, the result pass held off
    SWEEP_SNOOP_PORT,  // the tag pipe takes the result pass that writes owner data
    SWEEP_WRITE_DATA,  // write data arrives, the result pass held off
    SWEEP_WRITE_PORT,  // the tag pipe takes the result pass that writes the write data
    SWEEP_DBID,        // the DBID of a write is decided
    SWEEP_DECLINE      // the owner declines a forwarding snoop
  } sweep_e;

  function automatic string owner_data_name(input snp_result_t res);
    return res.data_pd ? "PD data" : res.data_ptl ? "partial data" : "clean data";
  endfunction

  // Run one case of a kind at each offset from the expiry: first, then resume to
  // last. The first offset falls before the expiry and the last after it, so
  // where both_sides is set both outcomes must be seen across the sweep.
  task automatic expiry_sweep(input sweep_e kind, input snp_result_t res, input req_op_e op,
                              input int first, input int resume, input int last,
                              input bit both_sides);
    bit contained;
    bit early;
    bit any_before;
    bit any_after;
    bit same_cycle;
    int same_cycles;
    string name;
    name = (kind inside {SWEEP_SNOOP_DATA, SWEEP_SNOOP_PORT}) ? owner_data_name(res) : op.name();
    any_before  = 1'b0;
    any_after   = 1'b0;
    same_cycles = 0;
    for (int offset = first; offset <= last; offset++) begin
      if (offset > first && offset < resume) continue;
      unique case (kind)
        SWEEP_SNOOP_DATA: begin
          dirty_snoop_case(res, offset, 4, $sformatf("%s %0d cycles from the expiry", name, offset),
                           contained);
          if (res.data_pd || res.data_ptl) begin
            expect_true(contained, $sformatf("%s at %0d: line contained", name, offset));
          end else begin
            expect_true(contained == (offset > 0), $sformatf(
                        "%s at %0d: contained %0b", name, offset, contained));
          end
          early = !contained;
        end
        SWEEP_SNOOP_PORT: begin
          dirty_snoop_case(res, -20, offset, $sformatf(
                           "%s, result port free %0d cycles from the expiry", name, offset),
                           contained);
          if (offset == first) expect_true(!contained, $sformatf("%s written before the expiry", name));
          if (offset == last) expect_true(contained, $sformatf("%s dropped at the expiry", name));
          early = !contained;
        end
        SWEEP_WRITE_DATA: begin
          dirty_write_case(op, offset, 4, $sformatf("%s data %0d cycles from the expiry", name, offset),
                           contained);
          expect_true(contained, $sformatf("%s data at %0d: line contained", name, offset));
          early = !contained;
        end
        SWEEP_WRITE_PORT: begin
          dirty_write_case(op, -20, offset, $sformatf(
                           "%s data, result port free %0d cycles from the expiry", name, offset),
                           contained);
          if (offset == first)
            expect_true(!contained, $sformatf("%s data written before the expiry", name));
          if (offset == last)
            expect_true(contained, $sformatf("%s data dropped at the expiry", name));
          early = !contained;
        end
        SWEEP_DBID: begin
          // A write told that it completed is contained, one that expires first gets
          // CompDBIDResp with NDERR and is not. A copy-back is contained either way.
          dbid_wait_case(op, offset, $sformatf(
                         "%s, data-buffer line free %0d cycles from the expiry", name, offset),
                         contained);
          early = reqs[req_count-1].dbid_seen && reqs[req_count-1].dbid_err == RESP_ERR_OK;
          if (op == REQ_WRITE_BACK_FULL) begin
            expect_true(contained, $sformatf("%s waiting for its DBID at %0d: line contained", name,
                                             offset));
          end else begin
            expect_true(contained == (reqs[req_count-1].dbid_err == RESP_ERR_OK), $sformatf(
                        "%s with DBID error %s: contained %0b", name,
                        reqs[req_count-1].dbid_err.name(), contained));
            if (offset == first) expect_true(contained, "write told it completed: line contained");
            if (offset == last) expect_true(!contained, "write given its DBID after the expiry");
          end
        end
        SWEEP_DECLINE: begin
          decline_case(offset, same_cycle);
          if (same_cycle) same_cycles++;
          early = 1'b1;
        end
      endcase
      if (early) any_before = 1'b1;
      else any_after = 1'b1;
    end
    if (both_sides) begin
      unique case (kind)
        SWEEP_DBID:
        expect_true(any_before && any_after, $sformatf(
                    "%s DBID decided on both sides of the expiry", name));
        SWEEP_WRITE_PORT:
        expect_true(any_before && any_after, $sformatf(
                    "%s result pass taken on both sides of the expiry", name));
        default:
        expect_true(any_before && any_after, "result pass taken on both sides of the expiry");
      endcase
    end
    if (kind == SWEEP_DECLINE) expect_true(same_cycles == 1, "an answer in the cycle of the absorb");
  endtask

  // An owner that declines a forwarding snoop ends the direct transfer, so an expiry
  // between its answer and the next pass completes the requester. The result pass
  // waits behind another one in the offer register, and the answer is moved across
  // the expiry cycle, which a first request that is never answered shows.
  task automatic test_decline_window();
    int a;
    int base;
    int expiry;
    phase_name = "expiry after a declined forwarding snoop";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    cfg.wdog_limit <= 12'd3;
    run(2);

    // Find the expiry cycle
    a = add(10, REQ_READ_SHARED, PLAN_DCT, cyc);
    reqs[a].stall_snp = 1'b1;
    reqs[a].may_expire = 1'b1;
    reqs[a].ack_manual = 1'b1;
    while (!reqs[a].absorbed) step();
    base   = reqs[a].alloc_cyc;
    expiry = reqs[a].wdog_cyc - 1 - base;
    drain("unanswered forwarding snoop absorbed");
    clear_absorbed();
    drain("unanswered forwarding snoop cleared");
    $display("tb_tracker: expiry %0d cycles after the allocation", expiry);

    // Move the answer from three cycles before the expiry to one after it
    decline_base = base;
    decline_expiry = expiry;
    expiry_sweep(SWEEP_DECLINE, '0, REQ_READ_SHARED, -3, -2, 1, 1'b0);
    cfg.wdog_limit <= 12'hfff;
  endtask

  // An entry that expires with its snoop unanswered asks for a containment pass, and
  // its clear waits for that pass
  task automatic test_contain();
    int a;
    int b;
    int taken;
    phase_name = "containment pass before the clear";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    cfg.wdog_limit <= 12'd3;
    run(2);
    taken = n_contain;
    p_contain_ready = 0;
    a = add(4, REQ_READ_SHARED, PLAN_SNOOP, cyc);
    reqs[a].stall_snp = 1'b1;
    reqs[a].may_expire = 1'b1;
    b = add(6, REQ_READ_UNIQUE, PLAN_MEM, cyc);
    reqs[b].stall_mem = 1'b1;
    reqs[b].may_expire = 1'b1;
    while (!(reqs[a].absorbed && reqs[b].absorbed)) step();
    while (!reqs[a].cdata_done) step();
    run(30);
    expect_true(contain_valid && contain_addr == line_of(reqs[a].a.addr) && !idle,
                "containment pass offered for the unanswered snoop");
    clear_absorbed();
    run(40);
    expect_true(live_entries >= 1 && contain_valid, "clear waits for the containment pass");
    p_contain_ready = 100;
    while (!reqs[b].mem_got) step();
    drain("containment pass taken");
    expect_true(n_contain - taken == 1, $sformatf(
                "%0d containment passes, expected 1", n_contain - taken));
    expect_true(live_entries == 0, "entries retired after the containment pass");
    p_contain_ready = 50;
    cfg.wdog_limit <= 12'hfff;
  endtask

  // Tick phase and expiry of the dirty-data containment cases
  int dirty_base;
  int dirty_expiry;
  int dirty_due;

  // Allocate the next case on the tick phase of the measured one
  function automatic int dirty_next_due();
    return dirty_base + 256 * ((cyc - dirty_base) / 256 + 1);
  endfunction

  function automatic snp_result_t owner_data(input bit got_data, input bit pd, input bit ptl);
    snp_result_t res;
    res = '0;
    res.got_data = got_data;
    res.data_pd = pd;
    res.data_ptl = ptl;
    res.data_resp = pd ? RESP_UD_PD : RESP_SC;
    return res;
  endfunction

  // Hold the result port with another request's result pass until a cycle from the
  // expiry, then let the tag pipe take passes again
  task automatic hold_results_until(input int a, input int release_at);
    while (!(reqs[a].absorbed || reqs[a].done) && cyc < dirty_due + dirty_expiry + release_at)
      step();
    p_pres_ready = 100;
  endtask

  // Finish a case: the requester acknowledges its completion, the clear follows
  task automatic dirty_case_end(input int a, input int taken, input string what,
                                output bit contained);
    while (!(reqs[a].absorbed || reqs[a].done)) step();
    reqs[a].ack_manual = 1'b0;
    if (reqs[a].cdata_done) completion_seen(a);
    drain(what);
    contained = reqs[a].contain_exp;
    if (!reqs[a].absorbed) $display("tb_tracker: %s: completed before the expiry", what);
    else if (contained) $display("tb_tracker: %s: absorbed and contained", what);
    else $display("tb_tracker: %s: absorbed, not contained", what);
    expect_true(n_contain - taken == (contained ? 1 : 0), $sformatf(
                "%s: %0d containment passes, expected %0d", what, n_contain - taken, contained));
    if (reqs[a].absorbed) begin
      clear_absorbed();
      drain($sformatf("%s, cleared", what));
    end
  endtask

  // A read whose owner answers at a cycle from the expiry, with the result port held
  // by another result pass until a second cycle
  task automatic dirty_snoop_case(input snp_result_t res, input int answer_at, input int release_at,
                                  input string what, output bit contained);
    int a;
    int b;
    int taken;
    snp_done_t d;
    dirty_due = dirty_next_due();
    taken = n_contain;
    a = add(4, REQ_READ_SHARED, PLAN_SNOOP, dirty_due);
    reqs[a].stall_snp = 1'b1;
    reqs[a].may_expire = 1'b1;
    reqs[a].ack_manual = 1'b1;
    b = add(2, REQ_READ_SHARED, PLAN_SNOOP, dirty_due + 256);
    p_pres_ready = 0;
    while (!reqs[a].snp_pushed) step();
    expect_true(reqs[a].alloc_cyc == dirty_due, $sformatf("%s: allocated at its tick phase", what));
    d.owner  = owner_t'(reqs[a].trk);
    d.result = res;
    snp_q.push_back('{due: dirty_due + dirty_expiry + answer_at, done: d});
    hold_results_until(a, release_at);
    dirty_case_end(a, taken, what, contained);
  endtask

  // A write whose data arrives at a cycle from the expiry, with the result port held
  // by another result pass until a second cycle
  task automatic dirty_write_case(input req_op_e op, input int data_at, input int release_at,
                                  input string what, output bit contained);
    int a;
    int b;
    int taken;
    db_evt_t e;
    dirty_due = dirty_next_due();
    taken = n_contain;
    a = add(5, op, PLAN_WR_COMP_DBID, dirty_due);
    reqs[a].hold_wdata = 1'b1;
    reqs[a].may_expire = 1'b1;
    reqs[a].snp_forced = 1'b1;
    reqs[a].snp_forced_on = 1'b0;
    b = add(2, REQ_READ_SHARED, PLAN_SNOOP, dirty_due + 256);
    p_pres_ready = 0;
    while (!reqs[a].dbid_seen) step();
    expect_true(reqs[a].alloc_cyc == dirty_due, $sformatf("%s: allocated at its tick phase", what));
    e = '0;
    e.owner = owner_t'(reqs[a].trk);
    e.opcode = (op inside {REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL,
                           REQ_WRITE_EVICT_FULL}) ? DAT_COPY_BACK_WR_DATA :
        DAT_NON_COPY_BACK_WR_DATA;
    e.resp = (op == REQ_WRITE_EVICT_FULL) ? RESP_UC : RESP_UD_PD;
    e.resp_err = RESP_ERR_OK;
    dat_q.push_back('{due: dirty_due + dirty_expiry + data_at - 1, evt: e});
    e.data_id = 1'b1;
    e.last = 1'b1;
    dat_q.push_back('{due: dirty_due + dirty_expiry + data_at, evt: e});
    hold_results_until(a, release_at);
    dirty_case_end(a, taken, what, contained);
  endtask

  // An atomic takes the owner's data and expires while its compute is outstanding,
  // between the result pass that started the compute and the one that writes the line
  task automatic dirty_atomic_case(input snp_result_t res, input string what, output bit contained);
    int a;
    int taken;
    snp_done_t d;
    taken = n_contain;
    a = add(6, REQ_ATOMIC_LOAD, PLAN_ATOMIC, cyc);
    reqs[a].snp_forced = 1'b1;
    reqs[a].snp_forced_on = 1'b1;
    reqs[a].stall_snp = 1'b1;
    reqs[a].stall_alu = 1'b1;
    reqs[a].may_expire = 1'b1;
    while (!reqs[a].snp_pushed) step();
    d.owner  = owner_t'(reqs[a].trk);
    d.result = res;
    snp_q.push_back('{due: cyc + 5, done: d});
    while (!reqs[a].alu_exp) step();
    dirty_due = cyc;
    dirty_case_end(a, taken, what, contained);
  endtask

  // An expired entry that drops dirty data no result pass has written asks for a
  // containment pass: owner data that passes the dirty state, SnpRespDataPtl data and
  // copy-back data, with the expiry moved across the arrival and across the tag
  // pipe taking the result pass
  task automatic test_contain_dirty();
    int a;
    bit contained;
    snp_result_t pd;
    snp_result_t ptl;
    snp_result_t clean;
    req_op_e lost_writes[7];
    phase_name = "containment of dropped dirty data";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    p_contain_ready = 50;
    cfg.wdog_limit <= 12'd3;
    run(2);
    pd = owner_data(1'b1, 1'b1, 1'b0);
    ptl = owner_data(1'b1, 1'b0, 1'b1);
    clean = owner_data(1'b1, 1'b0, 1'b0);
    lost_writes = '{
        REQ_WRITE_BACK_FULL,
        REQ_WRITE_BACK_PTL,
        REQ_WRITE_CLEAN_FULL,
        REQ_WRITE_UNIQUE_FULL,
        REQ_WRITE_UNIQUE_PTL,
        REQ_WRITE_NO_SNP_FULL,
        REQ_WRITE_NO_SNP_PTL
    };

    // Find the expiry cycle
    a = add(4, REQ_READ_SHARED, PLAN_SNOOP, cyc);
    reqs[a].stall_snp = 1'b1;
    reqs[a].may_expire = 1'b1;
    while (!reqs[a].absorbed) step();
    dirty_base   = reqs[a].alloc_cyc;
    dirty_expiry = reqs[a].wdog_cyc - 1 - dirty_base;
    drain("unanswered snoop absorbed");
    clear_absorbed();
    drain("unanswered snoop cleared");
    $display("tb_tracker: expiry %0d cycles after the allocation", dirty_expiry);

    // Owner data arriving around the expiry, with the result pass held off: dirty data
    // is contained whenever it came, clean data only when it is still awaited
    expiry_sweep(SWEEP_SNOOP_DATA, pd, REQ_READ_SHARED, -3, -2, 1, 1'b0);
    expiry_sweep(SWEEP_SNOOP_DATA, ptl, REQ_READ_SHARED, -3, -2, 1, 1'b0);
    expiry_sweep(SWEEP_SNOOP_DATA, clean, REQ_READ_SHARED, -3, -2, 1, 1'b0);

    // The tag pipe takes the result pass around the expiry: contained only when the
    // pass had not been offered by then
    expiry_sweep(SWEEP_SNOOP_PORT, pd, REQ_READ_SHARED, -10, -4, 2, 1'b1);
    expiry_sweep(SWEEP_SNOOP_PORT, ptl, REQ_READ_SHARED, -10, -4, 2, 1'b0);
    dirty_snoop_case(clean, -20, 2, "clean data, result port free after the expiry", contained);
    expect_true(!contained, "clean data: no containment");

    // Copy-back data and the data of writes given CompDBIDResp around the expiry:
    // contained whether or not the data has come
    foreach (lost_writes[k]) begin
      expiry_sweep(SWEEP_WRITE_DATA, clean, lost_writes[k], -3, -2, 1, 1'b0);
    end
    dirty_write_case(REQ_WRITE_EVICT_FULL, -2, 4, "WriteEvictFull data before the expiry",
                     contained);
    expect_true(!contained, "clean copy-back data: no containment");
    dirty_write_case(REQ_WRITE_EVICT_FULL, 4, 4, "WriteEvictFull data after the expiry",
                     contained);
    expect_true(!contained, "clean copy-back without data: no containment");

    // Write data and the tag pipe taking its result pass around the expiry
    foreach (lost_writes[k]) begin
      if (!(k inside {0, 3, 6})) continue;
      expiry_sweep(SWEEP_WRITE_PORT, clean, lost_writes[k], -10, -4, 2, 1'b1);
    end

    // An atomic keeps the owner's data past the result pass that starts its compute
    dirty_atomic_case(pd, "atomic with PD data, compute outstanding", contained);
    expect_true(contained, "atomic with PD data: line contained");
    dirty_atomic_case(clean, "atomic with clean data, compute outstanding", contained);
    expect_true(!contained, "atomic with clean data: no containment");
    cfg.wdog_limit <= 12'hfff;
  endtask

  // A write whose first pass waits for a data-buffer line, which another request
  // holds until a cycle from the expiry, so that its DBID is decided on either side
  task automatic dbid_wait_case(input req_op_e op, input int free_at, input string what,
                                output bit contained);
    int a;
    int b;
    int taken;
    set_pools(1, 32, 16, 8);
    db_hold_until = 1 << 30;
    b = add(3, REQ_READ_ONCE, PLAN_MEM, cyc);
    while (!reqs[b].done) step();
    dirty_due = dirty_next_due();
    db_hold_until = dirty_due + dirty_expiry + free_at;
    taken = n_contain;
    a = add(5, op, PLAN_WR_COMP_DBID, dirty_due);
    reqs[a].hold_wdata = 1'b1;
    reqs[a].may_expire = 1'b1;
    reqs[a].snp_forced = 1'b1;
    reqs[a].snp_forced_on = 1'b0;
    dirty_case_end(a, taken, what, contained);
    db_hold_until = 0;
    set_pools(40, 32, 16, 8);
  endtask

  // An expired write that owes its line data asks for a containment pass from the
  // decision of its CompDBIDResp, or from allocation for a copy-back, until the tag
  // pipe takes the result pass that writes the data
  task automatic test_contain_lost_write();
    bit contained;
    int a;
    req_op_e ops[3];
    phase_name = "containment of lost writes";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    p_contain_ready = 50;
    cfg.wdog_limit <= 12'd3;
    run(2);
    ops = '{REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_BACK_FULL};

    // Move the decision of the DBID across the expiry. A write told that it completed
    // is contained, one that expires first gets CompDBIDResp with NDERR and is not. A
    // copy-back is contained either way.
    foreach (ops[k]) begin
      expiry_sweep(SWEEP_DBID, '0, ops[k], -14, -8, 2, 1'b1);
    end

    // A write given DBIDResp without Comp still owes its requester a completion
    dirty_due = dirty_next_due();
    a = add(5, REQ_WRITE_UNIQUE_PTL, PLAN_WR_DBID, dirty_due);
    reqs[a].hold_wdata = 1'b1;
    reqs[a].may_expire = 1'b1;
    reqs[a].snp_forced = 1'b1;
    reqs[a].snp_forced_on = 1'b0;
    dirty_case_end(a, n_contain, "WriteUniquePtl given DBIDResp without Comp", contained);
    expect_true(!contained && reqs[a].comp_seen, "write owed its Comp: error Comp, no containment");
    cfg.wdog_limit <= 12'hfff;
  endtask

  // Copy-backs behind an absorbed line, chained and new, drop their data through the
  // error flow and contain the line; other writes there do not
  task automatic test_contain_error_flow();
    int head;
    int chained;
    int late;
    int taken;
    int count;
    int ids[$];
    req_op_e ops[5];
    phase_name = "containment by copy-backs behind an absorbed line";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);
    p_contain_ready = 50;
    cfg.wdog_limit <= 12'd3;
    run(2);
    ops = '{
        REQ_WRITE_BACK_FULL,
        REQ_WRITE_BACK_PTL,
        REQ_WRITE_CLEAN_FULL,
        REQ_WRITE_EVICT_FULL,
        REQ_WRITE_UNIQUE_FULL
    };

    // A copy-back chained in the tick interval of the stalled head expires with it
    taken = n_contain;
    count = n_error_contain;
    dirty_due = dirty_next_due();
    head = add(7, REQ_READ_ONCE, PLAN_MEM, dirty_due);
    reqs[head].stall_mem = 1'b1;
    reqs[head].may_expire = 1'b1;
    chained = add(7, REQ_WRITE_BACK_FULL, PLAN_WR_COMP_DBID, dirty_due + 1);
    reqs[chained].may_expire = 1'b1;

    // One chained in a later interval completes through the error flow
    late = add(7, REQ_WRITE_CLEAN_FULL, PLAN_WR_COMP_DBID, dirty_due + 300);
    reqs[late].may_expire = 1'b1;
    while (!reqs[head].absorbed) step();
    run(20);
    expect_true(reqs[chained].wdog_cyc > 0, "copy-back chained with the head expired with it");

    // New requests to the absorbed line
    foreach (ops[k]) begin
      ids.push_back(add(7, ops[k], PLAN_WR_COMP_DBID, cyc + 2 * k));
    end
    drain("writes behind an absorbed line");
    expect_true(reqs[late].err_flow, "copy-back chained in a later interval takes the error flow");
    foreach (ids[k]) expect_true(reqs[ids[k]].err_flow && reqs[ids[k]].done, $sformatf(
                                 "%s to the absorbed line completed through the error flow",
                                 ops[k].name()));
    expect_true(n_contain - taken == 5, $sformatf(
                "%0d containment passes behind the absorbed line, expected 5", n_contain - taken));
    expect_true(n_error_contain - count >= 4, $sformatf(
                "%0d containment passes from the error flow", n_error_contain - count));
    while (!reqs[head].mem_got) step();
    clear_absorbed();
    drain("absorbed line cleared");
    expect_true(live_entries == 0, "no entry live after the clear");
    cfg.wdog_limit <= 12'hfff;
  endtask

  task automatic test_slc();
    int id;
    phase_name = "SLC wait";
    $display("tb_tracker: %s", phase_name);
    set_ready(100, 100);

    // Idle read hit: the send leaves one cycle after the done
    for (int delay = 3; delay <= 12; delay++) begin
      id = add(delay % LINES, REQ_READ_SHARED, PLAN_SLC_HIT, cyc);
      reqs[id].slc_delay = delay;
      drain($sformatf("read hit with the SLC done %0d cycles after S5", delay));
      expect_true(reqs[id].cdata_cyc == reqs[id].slc_last_cyc + 1, $sformatf(
                  "CompData %0d cycles after the SLC done, expected 1",
                  reqs[id].cdata_cyc - reqs[id].slc_last_cyc
                  ));
    end

    // Read hits while the send register is busy take the arbiter
    set_ready(100, 30);
    for (int k = 0; k < 24; k++) begin
      id = add(k % LINES, REQ_READ_ONCE, PLAN_SLC_HIT, cyc + k / 4);
    end
    drain("read hits with a busy send port");

    // Several accesses per entry, each outcome with one, some outliving the next outcome
    set_ready(100, 100);
    p_slc = 100;
    slc_delay_max = 60;
    for (int k = 0; k < 12; k++) begin
      id = add(k % LINES, REQ_READ_UNIQUE, PLAN_SNOOP, cyc + k);
    end
    drain("reads with an SLC access on every pass");

    // A write whose merge outlives its Comp retires only after the done
    id = add(2, REQ_WRITE_UNIQUE_PTL, PLAN_WR_DBID, cyc);
    reqs[id].slc_delay = 150;
    while (!reqs[id].comp_seen) step();
    expect_true(reqs[id].slc_out > 0, "Comp sent while the SLC merge is outstanding");
    while (reqs[id].slc_out > 0) begin
      expect_true(live_entries == 1, "entry retired with an SLC access outstanding");
      step();
    end
    drain("write with a slow SLC merge");
    p_slc = 0;
    slc_delay_max = 30;
  endtask

  // Stash flows: the early Comp of StashOnce, CompData to the stash target and the
  // target's CompAck, with the watchdog in the stash phases
  task automatic test_stash();
    req_op_e once_ops[2];
    req_op_e write_ops[2];
    int a;
    int b;
    int c;
    phase_name = "stash";
    $display("tb_tracker: %s", phase_name);
    once_ops  = '{REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED};
    write_ops = '{REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH};
    set_ready(80, 80);
    p_noise = 10;
    for (int i = 0; i < 40; i++) begin
      void'(add(
          $urandom_range(LINES - 1), once_ops[i%2], PLAN_STASH_ONCE, cyc + rand_range(0, 80)
      ));
      void'(add(
          $urandom_range(LINES - 1), write_ops[i%2], PLAN_STASH_WRITE, cyc + rand_range(0, 80)
      ));
    end
    drain("stash requests with pulls and refusals");

    // Hold the RSP port so that the early Comp waits while the flow moves on
    set_ready(100, 5);
    for (int i = 0; i < 16; i++) begin
      void'(add(i % LINES, once_ops[i%2], PLAN_STASH_ONCE, cyc + rand_range(0, 10)));
    end
    drain("early Comps behind a held RSP port");
    set_ready(100, 100);
    p_noise = 0;

    // The stash snoop answer and the target's CompAck never come. Neither entry
    // owes its requester anything, so both only report and absorb.
    phase_name = "expiry in the stash phases";
    $display("tb_tracker: %s", phase_name);
    cfg.wdog_limit <= 12'd3;
    run(2);
    a = add(5, REQ_STASH_ONCE_SHARED, PLAN_STASH_ONCE, cyc);
    reqs[a].stall_stash_snp = 1'b1;
    reqs[a].may_expire = 1'b1;
    b = add(6, REQ_WRITE_UNIQUE_FULL_STASH, PLAN_STASH_WRITE, cyc);
    reqs[b].stash_ack_manual = 1'b1;
    reqs[b].may_expire = 1'b1;
    c = add(7, REQ_READ_SHARED, PLAN_MEM, cyc + 5);
    while (!reqs[b].cdata_done && !reqs[b].absorbed) step();
    expect_true(reqs[b].to_stash && reqs[b].cdata_done, "CompData sent to the stash target");
    while (!(reqs[a].absorbed && reqs[b].absorbed)) step();
    expect_true(reqs[a].early_seen && reqs[a].then_act == THEN_NONE,
                "expired StashOnce already had its Comp");
    expect_true(reqs[b].dbid_seen && reqs[b].dbid_op == RSP_COMP_DBID_RESP,
                "expired stash write already had its CompDBIDResp");
    send_stash_ack(b, cyc + 3);
    drain("stash entries absorbed");
    expect_true(reqs[c].done && !reqs[c].err_flow, "another line served beside the stash entries");
    clear_absorbed();
    drain("absorbed stash entries cleared");
    cfg.wdog_limit <= 12'hfff;
    $display(
        "tb_tracker: %0d early Comps (%0d still queued at a later outcome), %0d stash pulls, %0d refusals, %0d target CompAcks",
        n_early, n_early_held, n_stash_pull, n_stash_refuse, n_stash_ack);
    expect_true(
        n_early >= 56 && n_early_held > 0 && n_stash_pull > 0 && n_stash_refuse > 0 &&
                    n_stash_ack > 0,
        "stash flows run");
  endtask

  // Random traffic over few lines with every model knob moving
  task automatic test_random(input int count);
    int id;
    phase_name = "random";
    $display("tb_tracker: %s, %0d requests", phase_name, count);
    set_pools(24, 6, 4, 3);
    p_victim = 10;
    p_irsp = 15;
    p_noise = 10;
    p_vb_race = 30;
    p_slc = 20;
    slc_delay_max = 40;
    for (int k = 0; k < count; k++) begin
      set_ready(rand_range(40, 100), rand_range(30, 100));
      if (coin(5)) begin
        id = queue_req(
            make_req(
                $urandom_range(
                    LINES - 1
                ),
                random_op(
                    $urandom_range(2)
                ),
                req_err_e'(rand_range(
                    1, 3))
            ),
            cyc
        );
        reqs[id].plan = PLAN_ERROR;
        n_error++;
      end else if (coin(6)) begin
        id = add_stash($urandom_range(LINES - 1), cyc);
        reqs[id].want_victim = coin(p_victim);
      end else begin
        id = add_random($urandom_range(LINES - 1), cyc);
        reqs[id].want_victim = coin(p_victim);
      end
      if (k % 500 == 499) $display("tb_tracker: %0d requests queued at cycle %0d", k + 1, cyc);
      if (coin(30)) step();
      while (alloc_q.size() > 8) step();
    end
    drain("random traffic");
    p_slc = 0;
    slc_delay_max = 30;
    set_pools(40, 32, 16, 8);
    p_noise = 0;
    p_irsp  = 0;
  endtask

  initial begin
    $display("tb_tracker: start");
    checks = 0;
    errors = 0;
    req_count = 0;
    cyc = 0;
    last_progress = 0;
    wdog_seen = 0;
    clear_pending = 1'b0;
    n_converted = 0;
    irsp_wait_entries = 0;
    memrd_free_due = -1;
    db_hold_until = 0;
    p_vb_race = 0;
    n_replay = 0;
    n_vb_wait = 0;
    n_vb_race = 0;
    n_chained = 0;
    n_result = 0;
    n_error = 0;
    n_ingress = 0;
    n_ack = 0;
    n_merged_free = 0;
    n_lock_seen = 0;
    live_entries = 0;
    p_victim = 0;
    p_irsp = 0;
    p_noise = 0;
    p_slc = 0;
    slc_delay_max = 30;
    n_slc = 0;
    n_slc_multi = 0;
    n_stray = 0;
    n_contain = 0;
    p_contain_ready = 50;
    n_closed = 0;
    n_line_drop = 0;
    n_direct = 0;
    n_excl = 0;
    n_atomic = 0;
    n_early = 0;
    n_early_held = 0;
    n_stash_pull = 0;
    n_stash_refuse = 0;
    n_stash_ack = 0;
    foreach (trk_owner[i]) trk_owner[i] = -1;
    for (int v = 0; v < VB_ENTRIES; v++) begin
      vb_live[v] = 1'b0;
      vb_gen[v]  = 0;
      vb_dies[v] = -1;
      vb_born[v] = 0;
    end
    for (int c = 0; c < 4; c++) begin
      absorbed_by_class[c] = 0;
      allocs_by_class[c] = 0;
      retires_by_class[c] = 0;
      done_by_class[c] = 0;
    end

    // Test lines: several share SF and SLC sets
    lines[0]  = line_addr_t'(42'h1_000 | 3);
    lines[1]  = line_addr_t'(42'h2_000 | 3);
    lines[2]  = line_addr_t'(42'h3_000 | 3);
    lines[3]  = line_addr_t'(42'h4_000 | 17);
    lines[4]  = line_addr_t'(42'h5_000 | 17);
    lines[5]  = line_addr_t'(42'h6_000 | 40);
    lines[6]  = line_addr_t'(42'h7_000 | 41);
    lines[7]  = line_addr_t'(42'h8_000 | 42);
    lines[8]  = line_addr_t'(42'h9_000 | 100);
    lines[9]  = line_addr_t'(42'ha_000 | 2048 + 3);
    lines[10] = line_addr_t'(42'hb_000 | 300);
    lines[11] = line_addr_t'(42'hc_000 | 4000);
    set_pools(40, 32, 16, 8);
    set_ready(100, 100);

    // Reset with idle inputs
    rst_n = 1'b0;
    cfg = '0;
    cfg.wdog_limit = 12'hfff;
    alloc_valid = 1'b0;
    alloc = '0;
    irsp_valid = 1'b0;
    irsp = '0;
    vb_valid = '0;
    vb_addr = '0;
    vb_freed = '0;
    pres_ready = 1'b0;
    preq_ready = 1'b0;
    out_valid = 1'b0;
    out = '0;
    lock_sf_set = '0;
    lock_slc_set = '0;
    db_freed = 1'b0;
    memrd_freed = 1'b0;
    memwr_freed = 1'b0;
    snp_done_valid = 1'b0;
    snp_done = '0;
    rsp_valid = 1'b0;
    rsp = '0;
    dat_evt_valid = 1'b0;
    dat_evt = '0;
    slc_done_valid = 1'b0;
    slc_done = '0;
    monitor_valid = 1'b0;
    monitor = '0;
    alu_done_valid = 1'b0;
    alu_done = '0;
    absorb_clear = 1'b0;
    contain_ready = 1'b0;
    txrsp_ready = 1'b0;
    send_ready = 1'b0;
    send_done_valid = 1'b0;
    send_done_tag = '0;
    snp_cmd_valid = 1'b0;
    snp_cmd_owner = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    expect_true(idle && !preq_valid && !pres_valid && !txrsp_valid && !send_valid,
                "idle after reset");

    test_basic();
    test_alloc();
    test_chain();
    test_chain_race();
    test_victim();
    test_replay();
    test_merged_free();
    test_lost_free();
    test_reserve_refused();
    test_crossed_turns();
    test_error();
    test_dvm_error();
    test_atomic_error();
    test_rsp_merge();
    test_watchdog();
    test_absorb_release();
    test_contain();
    test_contain_dirty();
    test_contain_lost_write();
    test_contain_error_flow();
    test_stray_ack();
    test_slc();
    test_direct();
    test_decline_window();
    test_stash();
    test_random(1500);

    $display(
        "tb_tracker: %0d replays, %0d vb_waits (%0d freed near the outcome), %0d result passes",
        n_replay, n_vb_wait, n_vb_race, n_result);
    $display("tb_tracker: %0d chained requests, %0d error-flow requests, %0d ingress responses",
             n_chained, n_error, n_ingress);
    $display("tb_tracker: %0d CompAcks, %0d merged free pulses, %0d cycles with a lock to check",
             n_ack, n_merged_free, n_lock_seen);
    $display("tb_tracker: %0d SLC accesses, %0d while another of the entry was outstanding", n_slc,
             n_slc_multi);
    $display("tb_tracker: %0d stray CompAcks logged", n_stray);
    $display("tb_tracker: %0d containment passes", n_contain);
    $display("tb_tracker: %0d gathers closed and %0d lines freed by absorbing entries", n_closed,
             n_line_drop);
    expect_true(
        n_replay > 0 && n_vb_wait > 0 && n_vb_race > 0 && n_chained > 0 && n_error > 0 &&
                n_ingress > 0 && n_merged_free > 0 && n_lock_seen > 0 && n_slc > 0 &&
                n_slc_multi > 0 && n_closed > 0 && n_line_drop > 0,
        "every case was reached");
    $display("tb_tracker: %0d requests, %0d checks, %0d errors", req_count, checks, errors);
    if (errors != 0) $fatal(1, "tb_tracker: FAIL");
    $display("tb_tracker: PASS");
    $finish;
  end

endmodule
