// Tag-pipe unit testbench

module tb_tagpipe;

  import ehn_pkg::*;

  localparam int SLC_SETS = SLC_SETS_LAYOUT;
  localparam int SF_SETS = SF_SETS_LAYOUT;
  localparam int SLC_SET_W = $clog2(SLC_SETS);
  localparam int SF_SET_W = $clog2(SF_SETS);
  localparam int SF_BANK_AW = SF_SET_W - 2;
  localparam int SLC_TAG_BANK_AW = SLC_SET_W - 2;
  localparam int TIMEOUT = 40;

  // Requesters used by the decision cases
  localparam int REQ = 3;
  localparam int OWN = 7;
  localparam int SH1 = 9;
  localparam int SH2 = 12;

  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;

  logic clk;
  logic rst_n;

  // DUT

  cfg_t cfg;
  logic init_done;
  logic pres_valid;
  pass_req_t pres;
  logic pres_ready;
  logic preq_valid;
  pass_req_t preq;
  logic preq_ready;
  logic out_valid;
  pass_out_t out;
  logic [SF_SET_W-1:0] lock_sf_set;
  way_mask_t lock_sf_mask;
  logic [SLC_SET_W-1:0] lock_slc_set;
  way_mask_t lock_slc_mask;
  logic [3:0] resv;
  logic vpass_valid;
  vb_pass_t vpass;
  logic vpass_ready;
  logic contain_valid;
  line_addr_t contain_addr;
  logic contain_ready;
  logic vb_done_valid;
  vb_id_t vb_done_idx;
  logic vb_done_slc;
  logic [VB_ENTRIES-1:0] vb_valid;
  line_addr_t [VB_ENTRIES-1:0] vb_addr;
  logic vb_avail;
  logic [VB_TXN_IDS-1:0] vb_absorbed;
  vb_id_t vb_alloc_idx;
  logic vb_alloc_valid;
  vb_alloc_t vb_alloc;
  logic sf_rd_valid;
  logic [SF_SET_W-1:0] sf_rd_set;
  sf_entry_t [WAYS-1:0] sf_row;
  way_mask_t sf_single;
  way_mask_t sf_double;
  logic sf_degraded;
  logic sf_wr_valid;
  logic [SF_SET_W-1:0] sf_wr_set;
  sf_entry_t [WAYS-1:0] sf_wr_row;
  logic sf_init_valid;
  logic [SF_BANK_AW-1:0] sf_init_idx;
  logic sf_degrade_valid;
  logic [SF_SET_W-1:0] sf_degrade_set;
  logic sfp_re;
  logic [SF_SET_W-1:0] sfp_raddr;
  logic [PLRU_ROW_W-1:0] sfp_rdata;
  logic sfp_we;
  logic [SF_SET_W-1:0] sfp_waddr;
  logic [PLRU_ROW_W-1:0] sfp_wdata;
  logic slc_rd_valid;
  slc_rd_t slc_rd;
  slc_tag_entry_t [WAYS-1:0] slc_row;
  logic slc_wr_valid;
  slc_wr_t slc_wr;
  logic slc_init_valid;
  logic [SLC_TAG_BANK_AW-1:0] slc_init_idx;
  logic slc_dcmd_valid;
  slc_dcmd_t slc_dcmd;
  logic slc_dcmd_ready;
  way_mask_t slc_single;
  way_mask_t slc_double;
  logic maint_valid;
  slc_maint_t maint;
  logic maint_ready;
  logic fence_any;
  logic fence_all;
  logic fence_clear;
  logic slcp_re;
  logic [SLC_SET_W-1:0] slcp_raddr;
  logic [PLRU_ROW_W-1:0] slcp_rdata;
  logic slcp_we;
  logic [SLC_SET_W-1:0] slcp_waddr;
  logic [PLRU_ROW_W-1:0] slcp_wdata;
  logic snp_valid;
  snp_cmd_t snp;
  logic snp_ready;
  logic mem_valid;
  mem_cmd_t mem;
  logic [5:0] memrd_free;
  logic [4:0] memwr_free;
  logic [DB_LINE_W:0] db_free_count;
  db_line_t [1:0] db_take_line;
  logic [1:0] db_take_valid;
  owner_t [1:0] db_take_owner;
  line_addr_t [1:0] db_take_addr;
  logic db_take_operand;
  logic db_fence_valid;
  db_line_t db_fence_line;
  logic err_valid;
  err_rpt_t err;
  logic [CE_SOURCES-1:0] ce;
  logic idle;
  logic monitor_valid;
  monitor_req_t monitor;
  logic alu_cmd_valid;
  alu_cmd_t alu_cmd;
  logic alu_cmd_ready;

  ehn_tagpipe #(
      .SLC_SETS(SLC_SETS),
      .SF_SETS (SF_SETS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .o_init_done       (init_done),
      .i_pres_valid      (pres_valid),
      .i_pres            (pres),
      .o_pres_ready      (pres_ready),
      .i_preq_valid      (preq_valid),
      .i_preq            (preq),
      .o_preq_ready      (preq_ready),
      .o_out_valid       (out_valid),
      .o_out             (out),
      .o_lock_sf_set     (lock_sf_set),
      .i_lock_sf_mask    (lock_sf_mask),
      .o_lock_slc_set    (lock_slc_set),
      .i_lock_slc_mask   (lock_slc_mask),
      .i_resv            (resv),
      .i_vpass_valid     (vpass_valid),
      .i_vpass           (vpass),
      .o_vpass_ready     (vpass_ready),
      .o_vb_done_valid   (vb_done_valid),
      .o_vb_done_idx     (vb_done_idx),
      .o_vb_done_slc     (vb_done_slc),
      .i_vb_valid        (vb_valid),
      .i_vb_addr         (vb_addr),
      .i_vb_avail        (vb_avail),
      .i_vb_absorbed     (vb_absorbed),
      .i_vb_alloc_idx    (vb_alloc_idx),
      .i_vb_alloc_owner  (owner_t'(TRK_ENTRIES) + owner_t'(vb_alloc_idx)),
      .o_vb_alloc_valid  (vb_alloc_valid),
      .o_vb_alloc        (vb_alloc),
      .o_sf_rd_valid     (sf_rd_valid),
      .o_sf_rd_set       (sf_rd_set),
      .i_sf_row          (sf_row),
      .i_sf_single       (sf_single),
      .i_sf_double       (sf_double),
      .i_sf_degraded     (sf_degraded),
      .o_sf_wr_valid     (sf_wr_valid),
      .o_sf_wr_set       (sf_wr_set),
      .o_sf_wr_row       (sf_wr_row),
      .o_sf_init_valid   (sf_init_valid),
      .o_sf_init_idx     (sf_init_idx),
      .o_sf_degrade_valid(sf_degrade_valid),
      .o_sf_degrade_set  (sf_degrade_set),
      .o_sfp_re          (sfp_re),
      .o_sfp_raddr       (sfp_raddr),
      .i_sfp_rdata       (sfp_rdata),
      .o_sfp_we          (sfp_we),
      .o_sfp_waddr       (sfp_waddr),
      .o_sfp_wdata       (sfp_wdata),
      .o_slc_rd_valid    (slc_rd_valid),
      .o_slc_rd          (slc_rd),
      .i_slc_row         (slc_row),
      .i_slc_single      (slc_single),
      .i_slc_double      (slc_double),
      .o_slc_wr_valid    (slc_wr_valid),
      .o_slc_wr          (slc_wr),
      .o_slc_init_valid  (slc_init_valid),
      .o_slc_init_idx    (slc_init_idx),
      .o_slc_dcmd_valid  (slc_dcmd_valid),
      .o_slc_dcmd        (slc_dcmd),
      .i_slc_dcmd_ready  (slc_dcmd_ready),
      .i_slc_ddone_valid (1'b0),
      .i_slc_ddone       ('0),
      .i_maint_valid     (maint_valid),
      .i_maint           (maint),
      .o_maint_ready     (maint_ready),
      .i_contain_valid   (contain_valid),
      .i_contain_addr    (contain_addr),
      .o_contain_ready   (contain_ready),
      .i_fence_clear     (fence_clear),
      .o_fence_any       (fence_any),
      .o_fence_all       (fence_all),
      .o_slcp_re         (slcp_re),
      .o_slcp_raddr      (slcp_raddr),
      .i_slcp_rdata      (slcp_rdata),
      .o_slcp_we         (slcp_we),
      .o_slcp_waddr      (slcp_waddr),
      .o_slcp_wdata      (slcp_wdata),
      .o_snp_valid       (snp_valid),
      .o_snp             (snp),
      .i_snp_ready       (snp_ready),
      .o_mem_valid       (mem_valid),
      .o_mem             (mem),
      .i_memrd_free      (memrd_free),
      .i_memwr_free      (memwr_free),
      .i_db_free_count   (db_free_count),
      .i_db_take_line    (db_take_line),
      .o_db_take_valid   (db_take_valid),
      .o_db_take_owner   (db_take_owner),
      .o_db_take_addr    (db_take_addr),
      .o_db_take_operand (db_take_operand),
      .o_db_fence_valid  (db_fence_valid),
      .o_db_fence_line   (db_fence_line),
      .o_monitor_valid   (monitor_valid),
      .o_monitor         (monitor),
      .o_alu_cmd_valid   (alu_cmd_valid),
      .o_alu_cmd         (alu_cmd),
      .i_alu_cmd_ready   (alu_cmd_ready),
      .o_err_valid       (err_valid),
      .o_err             (err),
      .o_ce              (ce),
      .o_idle            (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Array models: SF rows (1-cycle RAM, registered row, then S3), pLRU 1R1W

  sf_entry_t [WAYS-1:0] sf_mem[SF_SETS];
  logic degraded_set[SF_SETS];
  way_mask_t inj_single[SF_SETS];
  way_mask_t inj_double[SF_SETS];
  logic [PLRU_ROW_W-1:0] sfp_mem[SF_SETS];
  logic [PLRU_ROW_W-1:0] sfp_flip[SF_SETS];
  logic [PLRU_ROW_W-1:0] slcp_mem[SLC_SETS];

  sf_entry_t [WAYS-1:0] row_s2;
  sf_entry_t [WAYS-1:0] row_s3;
  way_mask_t single_s2;
  way_mask_t single_s3;
  way_mask_t double_s2;
  way_mask_t double_s3;
  logic degraded_s2;
  logic degraded_s3;
  int sf_init_rows;
  int sfp_init_writes;

  // Garbage shown in a way with a double-bit error
  function automatic sf_entry_t garbage(input sf_entry_t entry);
    sf_entry_t bad;
    bad = entry;
    bad.state = SF_UNIQUE;
    bad.presence = 32'hffff_ffff;
    return bad;
  endfunction

  always @(posedge clk) begin
    if (sf_init_valid) begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        sf_mem[sf_init_idx*TAG_BANKS+bank] <= '0;
      end
      if (rst_n) sf_init_rows <= sf_init_rows + 1;
    end
    if (sf_wr_valid) begin
      sf_mem[sf_wr_set] <= sf_wr_row;
    end
    if (sf_rd_valid) begin
      row_s2 <= sf_mem[sf_rd_set];
      single_s2 <= inj_single[sf_rd_set];
      double_s2 <= inj_double[sf_rd_set];
      degraded_s2 <= degraded_set[sf_rd_set];
      inj_single[sf_rd_set] <= '0;
      inj_double[sf_rd_set] <= '0;
      for (int w = 0; w < WAYS; w++) begin
        if (inj_double[sf_rd_set][w]) row_s2[w] <= garbage(sf_mem[sf_rd_set][w]);
      end
    end
    row_s3 <= row_s2;
    single_s3 <= single_s2;
    double_s3 <= double_s2;
    degraded_s3 <= degraded_s2;
    if (sf_degrade_valid) degraded_set[sf_degrade_set] <= 1'b1;
  end

  assign sf_row = row_s3;
  assign sf_single = single_s3;
  assign sf_double = double_s3;
  assign sf_degraded = degraded_s3;

  always @(posedge clk) begin
    if (sfp_re) begin
      sfp_rdata <= sfp_mem[sfp_raddr] ^ sfp_flip[sfp_raddr];
      sfp_flip[sfp_raddr] <= '0;
    end
    if (sfp_we) begin
      sfp_mem[sfp_waddr] <= sfp_wdata;
      if (rst_n && !init_done) sfp_init_writes <= sfp_init_writes + 1;
    end
    if (slcp_re) slcp_rdata <= slcp_mem[slcp_raddr];
    if (slcp_we) slcp_mem[slcp_waddr] <= slcp_wdata;
  end

  // SLC tag rows: read in S1, decoded row shown in S3 like the SF row
  slc_tag_entry_t [WAYS-1:0] slc_mem[SLC_SETS];
  way_mask_t slc_inj_single[SLC_SETS];
  way_mask_t slc_inj_double[SLC_SETS];
  slc_tag_entry_t [WAYS-1:0] slc_row_s2;
  slc_tag_entry_t [WAYS-1:0] slc_row_s3;
  way_mask_t slc_single_s2;
  way_mask_t slc_single_s3;
  way_mask_t slc_double_s2;
  way_mask_t slc_double_s3;
  int slc_init_rows;

  always @(posedge clk) begin
    if (slc_init_valid) begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        slc_mem[slc_init_idx*TAG_BANKS+bank] <= '0;
      end
      if (rst_n) slc_init_rows <= slc_init_rows + 1;
    end
    if (slc_wr_valid) begin
      slc_mem[slc_wr.set[SLC_SET_W-1:0]] <= slc_wr.row;
    end
    if (slc_rd_valid) begin
      slc_row_s2 <= slc_mem[slc_rd.set[SLC_SET_W-1:0]];
      slc_single_s2 <= slc_inj_single[slc_rd.set[SLC_SET_W-1:0]];
      slc_double_s2 <= slc_inj_double[slc_rd.set[SLC_SET_W-1:0]];
      slc_inj_single[slc_rd.set[SLC_SET_W-1:0]] <= '0;
      slc_inj_double[slc_rd.set[SLC_SET_W-1:0]] <= '0;
    end
    slc_row_s3 <= slc_row_s2;
    slc_single_s3 <= slc_single_s2;
    slc_double_s3 <= slc_double_s2;
  end

  assign slc_row = slc_row_s3;
  assign slc_single = slc_single_s3;
  assign slc_double = slc_double_s3;

  // Encoder for pLRU words that the testbench seeds
  logic [PLRU_W-1:0] seed_tree;
  logic [PLRU_CHK_W-1:0] seed_check;

  ehn_secded_enc #(
      .DATA_W(PLRU_W)
  ) u_seed_enc (
      .i_data (seed_tree),
      .o_check(seed_check)
  );

  // Tracker locks, victim buffer and resources

  way_mask_t lock_tab[SF_SETS];
  assign lock_sf_mask = lock_tab[lock_sf_set];
  way_mask_t slc_lock_tab[SLC_SETS];
  assign lock_slc_mask = slc_lock_tab[lock_slc_set];

  logic vb_live[VB_ENTRIES];
  vb_id_t vb_alloc_idx_seen;
  line_addr_t vb_line_addr[VB_ENTRIES];

  // An entry is open when it is free and not both of its TxnIDs are held by records
  always_comb begin
    vb_avail = 1'b0;
    vb_alloc_idx = '0;
    for (int v = VB_ENTRIES - 1; v >= 0; v--) begin
      vb_valid[v] = vb_live[v];
      vb_addr[v]  = vb_line_addr[v];
      if (!vb_live[v] && !(vb_absorbed[v] && vb_absorbed[VB_ENTRIES+v])) begin
        vb_avail = 1'b1;
        vb_alloc_idx = vb_id_t'(v);
      end
    end
  end

  always @(posedge clk) begin
    if (vb_alloc_valid) begin
      vb_live[vb_alloc_idx] <= 1'b1;
      vb_line_addr[vb_alloc_idx] <= vb_alloc.addr;
      vb_alloc_idx_seen <= vb_alloc_idx;
    end
  end

  logic [DB_LINES-1:0] db_busy;
  int db_limit;
  int rd_slots;
  int wr_slots;

  // Data-buffer pool: the two lowest free lines are offered
  always_comb begin
    int free;
    free = 0;
    db_take_line = '0;
    for (int l = DB_LINES - 1; l >= 0; l--) begin
      if (!db_busy[l]) begin
        free++;
        db_take_line[1] = db_take_line[0];
        db_take_line[0] = db_line_t'(l);
      end
    end
    db_free_count = (DB_LINE_W + 1)'((free < db_limit) ? free : db_limit);
  end
  assign memrd_free = 6'(rd_slots);
  assign memwr_free = 5'(wr_slots);

  // Monitors

  typedef struct {
    int unsigned cycle;
    int port;
    pass_req_t pass;
  } accept_t;

  typedef struct {
    int unsigned cycle;
    int k;
    owner_t owner;
    db_line_t line;
  } take_t;

  accept_t accept_q[$];
  pass_out_t out_q[$];
  int unsigned out_cycle_q[$];
  snp_cmd_t snp_q[$];
  mem_cmd_t mem_q[$];
  take_t take_q[$];
  vb_alloc_t vba_q[$];
  vb_id_t vbd_q[$];
  int sfw_set_q[$];
  sf_entry_t [WAYS-1:0] sfw_row_q[$];
  int unsigned sfw_cycle_q[$];
  err_rpt_t err_q[$];
  db_line_t dbf_q[$];
  slc_dcmd_t dcmd_q[$];
  int unsigned dcmd_cycle_q[$];
  int slcw_set_q[$];
  slc_tag_entry_t [WAYS-1:0] slcw_row_q[$];
  int ce_plru;
  int degrade_count;
  monitor_req_t mon_q[$];
  alu_cmd_t alu_q[$];
  int operand_takes;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pres_valid && pres_ready) accept_q.push_back('{cycle, 0, pres});
      if (vpass_valid && vpass_ready) accept_q.push_back('{cycle, 1, pass_req_t'(0)});
      if (preq_valid && preq_ready) accept_q.push_back('{cycle, 2, preq});
      if (out_valid) begin
        out_q.push_back(out);
        out_cycle_q.push_back(cycle);
      end
      if (snp_valid && snp_ready) snp_q.push_back(snp);
      if (mem_valid) begin
        mem_q.push_back(mem);
        if (mem.write) wr_slots <= wr_slots - 1;
        else rd_slots <= rd_slots - 1;
      end
      for (int k = 0; k < 2; k++) begin
        if (db_take_valid[k]) begin
          take_q.push_back('{cycle, k, db_take_owner[k], db_take_line[k]});
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (db_take_valid[k]) db_busy[db_take_line[k]] <= 1'b1;
      end
      if (vb_alloc_valid) vba_q.push_back(vb_alloc);
      if (vb_done_valid) vbd_q.push_back(vb_done_idx);
      if (sf_wr_valid) begin
        sfw_set_q.push_back(int'(sf_wr_set));
        sfw_row_q.push_back(sf_wr_row);
        sfw_cycle_q.push_back(cycle);
      end
      if (err_valid) err_q.push_back(err);
      if (db_fence_valid) dbf_q.push_back(db_fence_line);
      if (slc_dcmd_valid) begin
        dcmd_q.push_back(slc_dcmd);
        dcmd_cycle_q.push_back(cycle);
      end
      if (slc_wr_valid) begin
        slcw_set_q.push_back(int'(slc_wr.set));
        slcw_row_q.push_back(slc_wr.row);
      end
      if (monitor_valid) mon_q.push_back(monitor);
      if (alu_cmd_valid && alu_cmd_ready) alu_q.push_back(alu_cmd);
      if (db_take_operand) operand_takes <= operand_takes + 1;
      if (ce[CE_PLRU]) ce_plru <= ce_plru + 1;
      if (sf_degrade_valid) degrade_count <= degrade_count + 1;
    end
  end

  // Bank port: a row write and a read never share a bank
  always @(posedge clk) begin
    if (rst_n && sf_rd_valid && sf_wr_valid) begin
      expect_true(sf_rd_set[1:0] != sf_wr_set[1:0], "SF read and write in one bank");
    end
  end

  // Helpers

  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_tagpipe: %s", what);
    end
  endfunction

  function automatic rnf_vec_t bit_of(input int rn);
    return rnf_vec_t'(1) << rn;
  endfunction

  function automatic line_addr_t line_at(input int set, input int tag);
    return line_addr_t'((longint'(tag) << SF_SET_W) | longint'(set));
  endfunction

  function automatic sf_entry_t entry_of(input sf_state_e state, input rnf_vec_t presence,
                                         input int owner, input line_addr_t addr);
    sf_entry_t entry;
    entry = '0;
    if (state != SF_INVALID) begin
      entry.state = state;
      entry.presence = presence;
      entry.owner = rnf_idx_t'(owner);
      entry.tag = SF_TAG_W'(addr >> SF_SET_W);
    end
    return entry;
  endfunction

  function automatic pass_req_t mk_pass(input pass_kind_e kind, input int trk, input req_op_e op,
                                        input line_addr_t addr, input int rn, input bit is_rnf);
    pass_req_t p;
    p = '0;
    p.kind = kind;
    p.trk = trk_id_t'(trk);
    p.opcode = op;
    p.addr = addr;
    p.rn = rn_idx_t'(rn);
    p.is_rnf = is_rnf;
    p.exp_comp_ack = is_read(op);
    return p;
  endfunction

  // Reference pLRU victim: halve the way range towards the older side while it holds a candidate
  function automatic int ref_victim(input logic [PLRU_W-1:0] tree, input way_mask_t cand);
    int low;
    int size;
    int node;
    bit left_any;
    bit right_any;
    bit go_right;
    low  = 0;
    size = WAYS;
    node = 0;
    while (size > 1) begin
      size = size / 2;
      left_any = 1'b0;
      right_any = 1'b0;
      for (int w = low; w < low + size; w++) left_any |= cand[w];
      for (int w = low + size; w < low + 2 * size; w++) right_any |= cand[w];
      go_right = tree[node] ? right_any : !left_any;
      if (go_right) low = low + size;
      node = 2 * node + (go_right ? 2 : 1);
    end
    return low;
  endfunction

  // Reference pLRU update: every node on the way's path points to the other half
  function automatic logic [PLRU_W-1:0] ref_touch(input logic [PLRU_W-1:0] tree, input int way);
    int low;
    int size;
    int node;
    bit upper;
    low  = 0;
    size = WAYS;
    node = 0;
    while (size > 1) begin
      size = size / 2;
      upper = (way >= low + size);
      tree[node] = !upper;
      if (upper) low = low + size;
      node = 2 * node + (upper ? 2 : 1);
    end
    return tree;
  endfunction

  task automatic clear_logs();
    accept_q.delete();
    out_q.delete();
    out_cycle_q.delete();
    snp_q.delete();
    mem_q.delete();
    take_q.delete();
    vba_q.delete();
    vbd_q.delete();
    sfw_set_q.delete();
    sfw_row_q.delete();
    sfw_cycle_q.delete();
    err_q.delete();
    dbf_q.delete();
    dcmd_q.delete();
    dcmd_cycle_q.delete();
    slcw_set_q.delete();
    slcw_row_q.delete();
    mon_q.delete();
    alu_q.delete();
  endtask

  task automatic refill_resources();
    db_busy = '0;
    db_limit = DB_LINES;
    rd_slots = MEM_RD_MAX;
    wr_slots = MEM_WR_MAX;
    resv = '0;
  endtask

  task automatic seed_plru(input int set, input logic [PLRU_W-1:0] tree);
    seed_tree = tree;
    #1;
    sfp_mem[set] = {seed_check, tree};
  endtask

  // Offer one pass on a port and wait until it is taken
  task automatic offer(input int port, input pass_req_t p);
    int waited;
    @(negedge clk);
    if (port == 0) begin
      pres_valid = 1'b1;
      pres = p;
    end else begin
      preq_valid = 1'b1;
      preq = p;
    end
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!((port == 0) ? pres_ready : preq_ready) && waited < TIMEOUT);
    expect_true(waited < TIMEOUT, "pass not taken");
    @(negedge clk);
    if (port == 0) pres_valid = 1'b0;
    else preq_valid = 1'b0;
  endtask

  // Wait for the outcome of the pass just taken
  task automatic wait_out(output pass_out_t result);
    int waited;
    waited = 0;
    while (out_q.size() == 0 && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    expect_true(out_q.size() == 1, "exactly one outcome");
    result = (out_q.size() != 0) ? out_q[0] : '0;
    @(negedge clk);
  endtask

  task automatic run(input int port, input pass_req_t p, output pass_out_t result);
    clear_logs();
    offer(port, p);
    wait_out(result);
  endtask

  // Put a line into a set at a way, other ways invalid
  task automatic place(input int set, input int way, input sf_entry_t entry);
    for (int w = 0; w < WAYS; w++) sf_mem[set][w] = '0;
    sf_mem[set][way] = entry;
  endtask

  // Decision cases written from the protocol

  typedef enum int {
    THEN_NONE,
    THEN_RESULT,
    THEN_COMPDATA,
    THEN_COMP
  } then_e;

  typedef struct {
    string name;
    req_op_e op;
    int rn;
    bit is_rnf;
    sf_state_e state;
    rnf_vec_t presence;
    int owner;
    bit bcast;
    bit bcast_all;
    // Result pass after the request pass
    bit result;
    bit snp_valid;
    snp_result_t snp;
    bit wdata_valid;
    resp_t wresp;
    bit late_double;
    // Expected
    snp_op_e x_snp;
    rnf_vec_t x_targets;
    bit x_ret;
    bit x_ret_all;
    int x_ret_rn;
    bit x_rd;
    bit x_wr;
    bit x_full;
    then_e x_then;
    resp_t x_resp;
    bit x_dbid;
    bit x_exp_snoop;
    bit x_exp_mem;
    bit x_exp_wdata;
    bit x_line;
    bit x_sf_write;
    bit x_sf_kept;  // no SF row write, also on a result pass
    sf_state_e x_state;
    rnf_vec_t x_presence;
    int x_owner;
  } case_t;

  case_t cases[$];

  function automatic case_t new_case(input string name, input req_op_e op, input sf_state_e state,
                                     input rnf_vec_t presence, input int owner);
    case_t c;
    c.name = name;
    c.op = op;
    c.rn = REQ;
    c.is_rnf = 1'b1;
    c.state = state;
    c.presence = presence;
    c.owner = owner;
    c.bcast = 1'b0;
    c.bcast_all = 1'b0;
    c.result = 1'b0;
    c.snp_valid = 1'b0;
    c.snp = '0;
    c.wdata_valid = 1'b0;
    c.wresp = RESP_I;
    c.late_double = 1'b0;
    c.x_snp = SNP_NOP;
    c.x_targets = '0;
    c.x_ret = 1'b0;
    c.x_ret_all = 1'b0;
    c.x_ret_rn = 0;
    c.x_rd = 1'b0;
    c.x_wr = 1'b0;
    c.x_full = 1'b1;
    c.x_then = THEN_NONE;
    c.x_resp = RESP_I;
    c.x_dbid = 1'b0;
    c.x_exp_snoop = 1'b0;
    c.x_exp_mem = 1'b0;
    c.x_exp_wdata = 1'b0;
    c.x_line = 1'b0;
    c.x_sf_write = 1'b0;
    c.x_sf_kept = 1'b0;
    c.x_state = SF_INVALID;
    c.x_presence = '0;
    c.x_owner = 0;
    return c;
  endfunction

  function automatic snp_result_t snp_res(input rnf_vec_t kept, input bit got_data, input bit pd,
                                          input resp_t data_resp, input int src);
    snp_result_t r;
    r = '0;
    r.kept = kept;
    r.got_data = got_data;
    r.data_pd = pd;
    r.data_resp = data_resp;
    r.data_src = rnf_idx_t'(src);
    r.resp_err = RESP_ERR_OK;
    if (got_data && data_resp == RESP_SD) begin
      r.sd_kept  = 1'b1;
      r.sd_owner = rnf_idx_t'(src);
    end
    return r;
  endfunction

  // Expected SF entry after the pass
  function automatic void sf_after(ref case_t c, input sf_state_e state, input rnf_vec_t presence,
                                   input int owner);
    c.x_sf_write = 1'b1;
    c.x_state = state;
    c.x_presence = presence;
    c.x_owner = owner;
  endfunction

  function automatic void snoop(ref case_t c, input snp_op_e op, input rnf_vec_t targets,
                                input bit ret, input int ret_rn);
    c.x_snp = op;
    c.x_targets = targets;
    c.x_ret = ret;
    c.x_ret_rn = ret_rn;
    c.x_exp_snoop = 1'b1;
    c.x_then = THEN_RESULT;
  endfunction

  // Snoop every other RN-F, asking all of them for data where the flow needs it
  function automatic void snoop_every(ref case_t c, input snp_op_e op, input bit ret);
    c.x_snp = op;
    c.x_targets = c.is_rnf ? ~bit_of(c.rn) : '1;
    c.x_ret = ret;
    c.x_ret_all = ret;
    c.x_exp_snoop = 1'b1;
    c.x_then = THEN_RESULT;
  endfunction

  task automatic build_cases();
    case_t c;
    rnf_vec_t r;
    rnf_vec_t o;
    rnf_vec_t s1;
    rnf_vec_t s2;
    r = bit_of(REQ);
    o = bit_of(OWN);
    s1 = bit_of(SH1);
    s2 = bit_of(SH2);

    // ReadOnce and ReadNoSnp
    c = new_case("ReadOnce miss", REQ_READ_ONCE, SF_INVALID, '0, 0);
    c.is_rnf = 1'b0;
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadOnce shared", REQ_READ_ONCE, SF_SHARED, s1 | s2, 0);
    c.is_rnf = 1'b0;
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadNoSnp unique", REQ_READ_NO_SNP, SF_UNIQUE, o, OWN);
    c.is_rnf = 1'b0;
    snoop(c, SNP_ONCE, o, 1, OWN);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadOnce owned, data kept", REQ_READ_ONCE, SF_OWNED, o | s1, OWN);
    c.is_rnf = 1'b0;
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 0, RESP_SD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_I;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadOnce unique, owner dropped", REQ_READ_ONCE, SF_UNIQUE, o, OWN);
    c.is_rnf = 1'b0;
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, OWN);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_line = 1;
    sf_after(c, SF_INVALID, '0, 0);
    cases.push_back(c);
    c = new_case("ReadOnce owned, data kept, row unchanged", REQ_READ_ONCE, SF_OWNED, o | s1, OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 0, RESP_SD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_I;
    c.x_line = 1;
    c.x_sf_kept = 1;
    cases.push_back(c);

    // A read from a listed RN-F drops its stale listing first
    c = new_case("ReadOnce from a listed sharer", REQ_READ_ONCE, SF_SHARED, r | s1, 0);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_line = 1;
    sf_after(c, SF_SHARED, s1, 0);
    cases.push_back(c);
    c = new_case("ReadNoSnp from the listed owner", REQ_READ_NO_SNP, SF_UNIQUE, r, REQ);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_line = 1;
    sf_after(c, SF_INVALID, '0, 0);
    cases.push_back(c);
    c = new_case("ReadOnce from the owner of an owned line", REQ_READ_ONCE, SF_OWNED, r | s1, REQ);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_line = 1;
    sf_after(c, SF_SHARED, s1, 0);
    cases.push_back(c);
    c = new_case("ReadOnce from an unlisted RN-F", REQ_READ_ONCE, SF_SHARED, s1 | s2, 0);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadOnce from a listed sharer, owned", REQ_READ_ONCE, SF_OWNED, o | r | s1, OWN);
    snoop(c, SNP_ONCE, o, 1, OWN);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadOnce from a listed sharer, owner keeps SD", REQ_READ_ONCE, SF_OWNED, o | r | s1,
                 OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 0, RESP_SD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_I;
    c.x_line = 1;
    sf_after(c, SF_OWNED, o | s1, OWN);
    cases.push_back(c);
    c = new_case("ReadNoSnp from the one sharer, owner keeps SD", REQ_READ_NO_SNP, SF_OWNED, o | r,
                 OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 0, RESP_SD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_I;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, o, OWN);
    cases.push_back(c);
    c = new_case("ReadOnce from a listed sharer, owner gone", REQ_READ_ONCE, SF_OWNED, o | r | s1,
                 OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, OWN);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_line = 1;
    sf_after(c, SF_SHARED, s1, 0);
    cases.push_back(c);
    c = new_case("ReadShared from the one sharer, owned", REQ_READ_SHARED, SF_OWNED, o | r, OWN);
    snoop(c, SNP_CLEAN, o, 1, OWN);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadShared from the one sharer, owner keeps SD", REQ_READ_SHARED, SF_OWNED, o | r,
                 OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 0, RESP_SD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_SC;
    c.x_line = 1;
    c.x_sf_kept = 1;
    cases.push_back(c);

    // ReadClean, ReadShared, ReadNotSharedDirty
    c = new_case("ReadShared miss", REQ_READ_SHARED, SF_INVALID, '0, 0);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UC;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);
    c = new_case("ReadClean shared", REQ_READ_CLEAN, SF_SHARED, s1 | s2, 0);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_SC;
    c.x_line = 1;
    sf_after(c, SF_SHARED, r | s1 | s2, 0);
    cases.push_back(c);
    c = new_case("ReadShared unique", REQ_READ_SHARED, SF_UNIQUE, o, OWN);
    snoop(c, SNP_SHARED, o, 1, OWN);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadClean unique", REQ_READ_CLEAN, SF_UNIQUE, o, OWN);
    snoop(c, SNP_CLEAN, o, 1, OWN);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadNotSharedDirty unique", REQ_READ_NOT_SHARED_DIRTY, SF_UNIQUE, o, OWN);
    snoop(c, SNP_NOT_SHARED_DIRTY, o, 1, OWN);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadShared owned", REQ_READ_SHARED, SF_OWNED, o | s1, OWN);
    snoop(c, SNP_CLEAN, o, 1, OWN);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadShared unique, degraded set", REQ_READ_SHARED, SF_UNIQUE, o, OWN);
    c.bcast = 1;
    snoop_every(c, SNP_CLEAN, 1);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadShared unique, data SC", REQ_READ_SHARED, SF_UNIQUE, o, OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 0, RESP_SC, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_SC;
    c.x_line = 1;
    sf_after(c, SF_SHARED, o | r, 0);
    cases.push_back(c);
    c = new_case("ReadShared unique, data SD", REQ_READ_SHARED, SF_UNIQUE, o, OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 0, RESP_SD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_SC;
    c.x_line = 1;
    sf_after(c, SF_OWNED, o | r, OWN);
    cases.push_back(c);
    c = new_case("ReadShared unique, data I_PD", REQ_READ_SHARED, SF_UNIQUE, o, OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 1, 1, RESP_I_PD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UD_PD;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);

    // A double-bit error in the row before the result pass degrades the set
    c = new_case("ReadShared unique, row lost, data I_PD", REQ_READ_SHARED, SF_UNIQUE, o, OWN);
    c.result = 1;
    c.late_double = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 1, 1, RESP_I_PD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UD_PD;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadClean unique, data I clean", REQ_READ_CLEAN, SF_UNIQUE, o, OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 1, 0, RESP_I, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UC;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);
    c = new_case("ReadShared owned, no data", REQ_READ_SHARED, SF_OWNED, o | s1, OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, OWN);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_SC;
    c.x_line = 1;
    sf_after(c, SF_SHARED, s1 | r, 0);
    cases.push_back(c);

    // ReadUnique
    c = new_case("ReadUnique miss", REQ_READ_UNIQUE, SF_INVALID, '0, 0);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UC;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);
    c = new_case("ReadUnique shared", REQ_READ_UNIQUE, SF_SHARED, r | s1 | s2, 0);
    snoop(c, SNP_UNIQUE, s1 | s2, 0, 0);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadUnique owned", REQ_READ_UNIQUE, SF_OWNED, o | s1, OWN);
    snoop(c, SNP_UNIQUE, o | s1, 1, OWN);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("ReadUnique shared, result", REQ_READ_UNIQUE, SF_SHARED, s1 | s2, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, 0);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UC;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);
    c = new_case("ReadUnique owned, data I_PD", REQ_READ_UNIQUE, SF_OWNED, o | s1, OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 1, 1, RESP_I_PD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UD_PD;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);
    c = new_case("ReadUnique unique, no data", REQ_READ_UNIQUE, SF_UNIQUE, o, OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, OWN);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UC;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);

    // CleanUnique and MakeUnique
    c = new_case("CleanUnique sole sharer", REQ_CLEAN_UNIQUE, SF_SHARED, r, 0);
    c.x_then = THEN_COMP;
    c.x_resp = RESP_UC;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);
    c = new_case("CleanUnique miss", REQ_CLEAN_UNIQUE, SF_INVALID, '0, 0);
    c.x_then = THEN_COMP;
    c.x_resp = RESP_UC;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);
    c = new_case("CleanUnique shared", REQ_CLEAN_UNIQUE, SF_SHARED, r | s1, 0);
    snoop(c, SNP_CLEAN_INVALID, s1, 0, 0);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("CleanUnique owned, dirty data", REQ_CLEAN_UNIQUE, SF_OWNED, o | r, OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 1, 1, RESP_I_PD, OWN);
    c.x_wr = 1;
    c.x_then = THEN_COMP;
    c.x_resp = RESP_UC;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);
    c = new_case("MakeUnique shared", REQ_MAKE_UNIQUE, SF_SHARED, r | s1 | s2, 0);
    snoop(c, SNP_MAKE_INVALID, s1 | s2, 0, 0);
    cases.push_back(c);
    c = new_case("MakeUnique shared, result", REQ_MAKE_UNIQUE, SF_SHARED, r | s1, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, 0);
    c.x_then = THEN_COMP;
    c.x_resp = RESP_UC;
    sf_after(c, SF_UNIQUE, r, REQ);
    cases.push_back(c);

    // Evict
    c = new_case("Evict sharer", REQ_EVICT, SF_SHARED, r | s1, 0);
    c.x_then = THEN_COMP;
    sf_after(c, SF_SHARED, s1, 0);
    cases.push_back(c);
    c = new_case("Evict owner", REQ_EVICT, SF_UNIQUE, r, REQ);
    c.x_then = THEN_COMP;
    sf_after(c, SF_INVALID, '0, 0);
    cases.push_back(c);
    c = new_case("Evict miss", REQ_EVICT, SF_INVALID, '0, 0);
    c.x_then = THEN_COMP;
    cases.push_back(c);

    // Copy-backs
    c = new_case("WriteBackFull owner", REQ_WRITE_BACK_FULL, SF_UNIQUE, r, REQ);
    c.x_dbid = 1;
    c.x_exp_wdata = 1;
    c.x_then = THEN_RESULT;
    c.x_line = 1;
    sf_after(c, SF_INVALID, '0, 0);
    cases.push_back(c);
    c = new_case("WriteCleanFull owned", REQ_WRITE_CLEAN_FULL, SF_OWNED, r | s1, REQ);
    c.x_dbid = 1;
    c.x_exp_wdata = 1;
    c.x_then = THEN_RESULT;
    c.x_line = 1;
    sf_after(c, SF_SHARED, r | s1, 0);
    cases.push_back(c);
    c = new_case("WriteBackFull owner, dirty data", REQ_WRITE_BACK_FULL, SF_UNIQUE, r, REQ);
    c.result = 1;
    c.wdata_valid = 1;
    c.wresp = RESP_UD_PD;
    c.x_wr = 1;
    cases.push_back(c);
    c = new_case("WriteBackPtl owner, dirty data", REQ_WRITE_BACK_PTL, SF_UNIQUE, r, REQ);
    c.result = 1;
    c.wdata_valid = 1;
    c.wresp = RESP_UD_PD;
    c.x_wr = 1;
    c.x_full = 0;
    cases.push_back(c);
    c = new_case("WriteBackFull not listed", REQ_WRITE_BACK_FULL, SF_UNIQUE, o, OWN);
    c.result = 1;
    c.wdata_valid = 1;
    c.wresp = RESP_UD_PD;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("WriteBackFull owner, data I", REQ_WRITE_BACK_FULL, SF_UNIQUE, r, REQ);
    c.result = 1;
    c.wdata_valid = 1;
    c.wresp = RESP_I;
    c.x_line = 1;
    cases.push_back(c);

    // WriteUnique and WriteNoSnp
    c = new_case("WriteUniqueFull shared", REQ_WRITE_UNIQUE_FULL, SF_SHARED, s1 | s2, 0);
    c.is_rnf = 1'b0;
    snoop(c, SNP_MAKE_INVALID, s1 | s2, 0, 0);
    c.x_dbid = 1;
    c.x_exp_wdata = 1;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("WriteNoSnpPtl miss", REQ_WRITE_NO_SNP_PTL, SF_INVALID, '0, 0);
    c.is_rnf = 1'b0;
    c.x_dbid = 1;
    c.x_exp_wdata = 1;
    c.x_then = THEN_RESULT;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("WriteUniquePtl unique", REQ_WRITE_UNIQUE_PTL, SF_UNIQUE, o, OWN);
    c.is_rnf = 1'b0;
    snoop(c, SNP_CLEAN_INVALID, o, 0, 0);
    c.x_dbid = 1;
    c.x_exp_wdata = 1;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("WriteUniquePtl unique, result", REQ_WRITE_UNIQUE_PTL, SF_UNIQUE, o, OWN);
    c.is_rnf = 1'b0;
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 1, 1, RESP_I_PD, OWN);
    c.wdata_valid = 1;
    c.x_wr = 1;
    c.x_full = 0;
    sf_after(c, SF_INVALID, '0, 0);
    cases.push_back(c);

    // Cache maintenance
    c = new_case("CleanShared unique", REQ_CLEAN_SHARED, SF_UNIQUE, o, OWN);
    snoop(c, SNP_CLEAN_SHARED, o, 0, 0);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("CleanShared shared", REQ_CLEAN_SHARED, SF_SHARED, s1, 0);
    c.x_then = THEN_COMP;
    cases.push_back(c);
    c = new_case("CleanShared unique, dirty", REQ_CLEAN_SHARED, SF_UNIQUE, o, OWN);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 1, RESP_UD_PD, OWN);
    c.x_wr = 1;
    c.x_then = THEN_COMP;
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("CleanInvalid shared", REQ_CLEAN_INVALID, SF_SHARED, s1 | s2, 0);
    snoop(c, SNP_CLEAN_INVALID, s1 | s2, 0, 0);
    c.x_line = 1;
    cases.push_back(c);
    c = new_case("CleanInvalid shared, result", REQ_CLEAN_INVALID, SF_SHARED, s1 | s2, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, 0);
    c.x_then = THEN_COMP;
    c.x_line = 1;
    sf_after(c, SF_INVALID, '0, 0);
    cases.push_back(c);
    c = new_case("MakeInvalid unique", REQ_MAKE_INVALID, SF_UNIQUE, o, OWN);
    snoop(c, SNP_MAKE_INVALID, o, 0, 0);
    cases.push_back(c);
    c = new_case("MakeInvalid miss", REQ_MAKE_INVALID, SF_INVALID, '0, 0);
    c.x_then = THEN_COMP;
    cases.push_back(c);
  endtask

  // Flows in a degraded set, where the SF entry is not trusted. Every flow that would snoop a
  // holder, read memory or complete without a snoop snoops every other RN-F, reads memory only
  // after a gather without data, and rebuilds the entry from the responses. Evict and the
  // copy-backs follow the data flit's own state. Each case runs again under whole-filter broadcast.
  task automatic build_blind_cases();
    case_t c;
    case_t blind[$];
    rnf_vec_t r;
    rnf_vec_t o;
    rnf_vec_t s1;
    rnf_vec_t s2;
    r = bit_of(REQ);
    o = bit_of(OWN);
    s1 = bit_of(SH1);
    s2 = bit_of(SH2);

    // ReadOnce and ReadNoSnp
    c = new_case("ReadOnce miss", REQ_READ_ONCE, SF_INVALID, '0, 0);
    c.is_rnf = 1'b0;
    snoop_every(c, SNP_ONCE, 1);
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("ReadNoSnp shared", REQ_READ_NO_SNP, SF_SHARED, s1 | s2, 0);
    c.is_rnf = 1'b0;
    snoop_every(c, SNP_ONCE, 1);
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("ReadOnce result, lone holder keeps UC", REQ_READ_ONCE, SF_SHARED, s1, 0);
    c.is_rnf = 1'b0;
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 0, RESP_UC, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_I;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, o, OWN);
    blind.push_back(c);
    c = new_case("ReadOnce result, no data", REQ_READ_ONCE, SF_SHARED, s1, 0);
    c.is_rnf = 1'b0;
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, 0);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_line = 1;
    sf_after(c, SF_INVALID, '0, 0);
    blind.push_back(c);
    c = new_case("ReadOnce result, lone sharer keeps SC", REQ_READ_ONCE, SF_UNIQUE, s2, SH2);
    c.is_rnf = 1'b0;
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(s1, 1, 0, RESP_SC, SH1);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_I;
    c.x_line = 1;
    sf_after(c, SF_SHARED, s1, 0);
    blind.push_back(c);
    c = new_case("ReadOnce result, two sharers keep SC", REQ_READ_ONCE, SF_SHARED, s1, 0);
    c.is_rnf = 1'b0;
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(s1 | s2, 1, 0, RESP_SC, SH2);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_I;
    c.x_line = 1;
    sf_after(c, SF_SHARED, s1 | s2, 0);
    blind.push_back(c);
    c = new_case("ReadOnce result, owner keeps SD beside a sharer", REQ_READ_ONCE, SF_SHARED, s2, 0);
    c.is_rnf = 1'b0;
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o | s1, 1, 0, RESP_SD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_I;
    c.x_line = 1;
    sf_after(c, SF_OWNED, o | s1, OWN);
    blind.push_back(c);
    c = new_case("ReadOnce result, requester listed as owner", REQ_READ_ONCE, SF_UNIQUE, r, REQ);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, 0);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_line = 1;
    sf_after(c, SF_INVALID, '0, 0);
    blind.push_back(c);
    c = new_case("ReadOnce result, requester listed, sharers keep SC", REQ_READ_ONCE, SF_SHARED,
                 r | s1 | s2, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(s1 | s2, 1, 0, RESP_SC, SH1);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_I;
    c.x_line = 1;
    sf_after(c, SF_SHARED, s1 | s2, 0);
    blind.push_back(c);

    // ReadClean, ReadShared, ReadNotSharedDirty
    c = new_case("ReadShared miss", REQ_READ_SHARED, SF_INVALID, '0, 0);
    snoop_every(c, SNP_CLEAN, 1);
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("ReadClean shared", REQ_READ_CLEAN, SF_SHARED, s1 | s2, 0);
    snoop_every(c, SNP_CLEAN, 1);
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("ReadNotSharedDirty unique", REQ_READ_NOT_SHARED_DIRTY, SF_UNIQUE, o, OWN);
    snoop_every(c, SNP_CLEAN, 1);
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("ReadShared result, sharer keeps SC", REQ_READ_SHARED, SF_INVALID, '0, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(s1, 1, 0, RESP_SC, SH1);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_SC;
    c.x_line = 1;
    sf_after(c, SF_SHARED, s1 | r, 0);
    blind.push_back(c);
    c = new_case("ReadShared result, owner keeps SD", REQ_READ_SHARED, SF_UNIQUE, s2, SH2);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o | s1, 1, 0, RESP_SD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_SC;
    c.x_line = 1;
    sf_after(c, SF_OWNED, o | s1 | r, OWN);
    blind.push_back(c);
    c = new_case("ReadClean result, no holder", REQ_READ_CLEAN, SF_SHARED, s1, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, 0);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UC;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    blind.push_back(c);

    // ReadUnique: no memory read in parallel with the snoop
    c = new_case("ReadUnique miss", REQ_READ_UNIQUE, SF_INVALID, '0, 0);
    snoop_every(c, SNP_UNIQUE, 1);
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("ReadUnique shared", REQ_READ_UNIQUE, SF_SHARED, r | s1 | s2, 0);
    snoop_every(c, SNP_UNIQUE, 1);
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("ReadUnique result, dirty data", REQ_READ_UNIQUE, SF_INVALID, '0, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 1, 1, RESP_I_PD, OWN);
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UD_PD;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    blind.push_back(c);
    c = new_case("ReadUnique result, no data", REQ_READ_UNIQUE, SF_SHARED, s1, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, 0);
    c.x_rd = 1;
    c.x_exp_mem = 1;
    c.x_then = THEN_COMPDATA;
    c.x_resp = RESP_UC;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, r, REQ);
    blind.push_back(c);

    // CleanUnique and MakeUnique
    c = new_case("CleanUnique sole sharer", REQ_CLEAN_UNIQUE, SF_SHARED, r, 0);
    snoop_every(c, SNP_CLEAN_INVALID, 0);
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("MakeUnique miss", REQ_MAKE_UNIQUE, SF_INVALID, '0, 0);
    snoop_every(c, SNP_MAKE_INVALID, 0);
    blind.push_back(c);
    c = new_case("CleanUnique result, dirty data", REQ_CLEAN_UNIQUE, SF_SHARED, r, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 1, 1, RESP_I_PD, OWN);
    c.x_wr = 1;
    c.x_then = THEN_COMP;
    c.x_resp = RESP_UC;
    sf_after(c, SF_UNIQUE, r, REQ);
    blind.push_back(c);

    // Evict and copy-backs
    c = new_case("Evict sharer", REQ_EVICT, SF_SHARED, r | s1, 0);
    c.x_then = THEN_COMP;
    sf_after(c, SF_SHARED, s1, 0);
    blind.push_back(c);
    c = new_case("WriteBackFull not listed, dirty data", REQ_WRITE_BACK_FULL, SF_UNIQUE, o, OWN);
    c.result = 1;
    c.wdata_valid = 1;
    c.wresp = RESP_UD_PD;
    c.x_wr = 1;
    blind.push_back(c);
    c = new_case("WriteBackPtl not listed, clean data", REQ_WRITE_BACK_PTL, SF_INVALID, '0, 0);
    c.result = 1;
    c.wdata_valid = 1;
    c.wresp = RESP_UC;
    c.x_line = 1;
    blind.push_back(c);

    // WriteUnique and WriteNoSnp
    c = new_case("WriteUniqueFull miss", REQ_WRITE_UNIQUE_FULL, SF_INVALID, '0, 0);
    c.is_rnf = 1'b0;
    snoop_every(c, SNP_MAKE_INVALID, 0);
    c.x_dbid = 1;
    c.x_exp_wdata = 1;
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("WriteNoSnpPtl miss", REQ_WRITE_NO_SNP_PTL, SF_INVALID, '0, 0);
    c.is_rnf = 1'b0;
    snoop_every(c, SNP_CLEAN_INVALID, 0);
    c.x_dbid = 1;
    c.x_exp_wdata = 1;
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("WriteUniquePtl result", REQ_WRITE_UNIQUE_PTL, SF_INVALID, '0, 0);
    c.is_rnf = 1'b0;
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res('0, 0, 0, RESP_I, 0);
    c.wdata_valid = 1;
    c.x_wr = 1;
    c.x_full = 0;
    blind.push_back(c);

    // Cache maintenance
    c = new_case("CleanShared miss", REQ_CLEAN_SHARED, SF_INVALID, '0, 0);
    snoop_every(c, SNP_CLEAN_SHARED, 0);
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("CleanShared result, lone dirty holder", REQ_CLEAN_SHARED, SF_SHARED, s1, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 1, RESP_UD_PD, OWN);
    c.x_wr = 1;
    c.x_then = THEN_COMP;
    sf_after(c, SF_UNIQUE, o, OWN);
    blind.push_back(c);
    c = new_case("CleanShared result, lone SD owner cleaned to SC", REQ_CLEAN_SHARED, SF_UNIQUE, s1,
                 SH1);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 1, 1, RESP_SC_PD, OWN);
    c.x_wr = 1;
    c.x_then = THEN_COMP;
    sf_after(c, SF_SHARED, o, 0);
    blind.push_back(c);
    c = new_case("CleanShared result, lone holder without data", REQ_CLEAN_SHARED, SF_SHARED, s1, 0);
    c.result = 1;
    c.snp_valid = 1;
    c.snp = snp_res(o, 0, 0, RESP_I, 0);
    c.x_then = THEN_COMP;
    c.x_line = 1;
    sf_after(c, SF_UNIQUE, o, OWN);
    blind.push_back(c);
    c = new_case("CleanInvalid miss", REQ_CLEAN_INVALID, SF_INVALID, '0, 0);
    snoop_every(c, SNP_CLEAN_INVALID, 0);
    c.x_line = 1;
    blind.push_back(c);
    c = new_case("MakeInvalid shared", REQ_MAKE_INVALID, SF_SHARED, s1, 0);
    snoop_every(c, SNP_MAKE_INVALID, 0);
    blind.push_back(c);

    foreach (blind[i]) begin
      c = blind[i];
      c.name = {c.name, ", degraded set"};
      c.bcast = 1'b1;
      cases.push_back(c);
      c = blind[i];
      c.name = {c.name, ", broadcast"};
      c.bcast_all = 1'b1;
      cases.push_back(c);
    end
  endtask

  // Run one case: a request pass, and a result pass where the case has one
  task automatic run_case(input int idx, input case_t c);
    int set;
    int way;
    line_addr_t addr;
    pass_req_t p;
    pass_out_t result;
    then_e then_seen;
    bit took_line;
    int write_idx;

    set  = 16 + idx;
    way  = idx % WAYS;
    addr = line_at(set, 100 + idx);
    refill_resources();
    degraded_set[set] = c.bcast;
    cfg.bcast_all = c.bcast_all;
    place(set, way, entry_of(c.state, c.presence, c.owner, addr));
    p = mk_pass(PASS_REQUEST, idx % TRK_ENTRIES, c.op, addr, c.rn, c.is_rnf);
    run(2, p, result);

    if (c.result) begin
      expect_true(result.then_result, {c.name, ": request pass asks for a result pass"});
      p.kind = PASS_RESULT;
      p.ctx = result.ctx;
      p.has_line = result.has_line;
      p.line = result.line;
      p.snp_valid = c.snp_valid;
      p.snp = c.snp;
      p.wdata_valid = c.wdata_valid;
      p.wdata.resp = c.wresp;
      p.wdata.resp_err = RESP_ERR_OK;
      if (c.late_double) inj_double[set][way] = 1'b1;
      run(0, p, result);
    end

    // Snoop
    if (c.x_snp == SNP_NOP) begin
      expect_true(snp_q.size() == 0, {c.name, ": no snoop"});
    end else begin
      expect_true(snp_q.size() == 1, {c.name, ": one snoop"});
      if (snp_q.size() == 1) begin
        expect_true(snp_q[0].opcode == c.x_snp, $sformatf(
                    "%s: snoop %s, expected %s", c.name, snp_q[0].opcode.name(), c.x_snp.name()));
        expect_true(snp_q[0].targets == c.x_targets, $sformatf(
                    "%s: targets %h, expected %h", c.name, snp_q[0].targets, c.x_targets));
        expect_true(
            snp_q[0].ret_valid == c.x_ret && snp_q[0].ret_all == c.x_ret_all &&
                    (!c.x_ret || c.x_ret_all || snp_q[0].ret_rn == rnf_idx_t'(c.x_ret_rn)),
            {c.name, ": RetToSrc target"});
        expect_true(snp_q[0].owner == owner_t'(p.trk) && snp_q[0].addr == addr, {
                    c.name, ": snoop owner and address"});
      end
    end

    // Memory
    expect_true(mem_q.size() == int'(c.x_rd) + int'(c.x_wr), {c.name, ": memory commands"});
    if (mem_q.size() == 1) begin
      expect_true(mem_q[0].write == c.x_wr && mem_q[0].addr == addr && mem_q[0].trk == p.trk, {
                  c.name, ": memory command kind"});
      if (c.x_wr) expect_true(mem_q[0].full == c.x_full, {c.name, ": full or partial write"});
      expect_true(mem_q[0].line == (c.result ? p.line : take_q[0].line), {
                  c.name, ": memory command line"});
    end

    // Outcome
    if (result.then_result) then_seen = THEN_RESULT;
    else if (result.then_compdata) then_seen = THEN_COMPDATA;
    else if (result.then_comp) then_seen = THEN_COMP;
    else then_seen = THEN_NONE;
    expect_true(!result.replay && !result.vb_wait, {c.name, ": pass took effect"});
    expect_true(then_seen == c.x_then, $sformatf(
                "%s: then %s, expected %s", c.name, then_seen.name(), c.x_then.name()));
    if (c.x_then == THEN_COMPDATA || c.x_then == THEN_COMP) begin
      expect_true(result.resp == c.x_resp, $sformatf(
                  "%s: resp %0d, expected %0d", c.name, result.resp, c.x_resp));
    end
    expect_true(result.send_dbid == c.x_dbid && (!c.x_dbid || result.dbid_op == RSP_COMP_DBID_RESP),
                {c.name, ": DBID response"});
    if (!c.result) begin
      expect_true(
          result.exp_snoop == c.x_exp_snoop && result.exp_mem == c.x_exp_mem &&
                  result.exp_wdata == c.x_exp_wdata,
          {c.name, ": expected events"});
    end
    took_line = result.has_line || result.line_handed;
    expect_true(took_line == (c.x_line || c.x_wr), {c.name, ": data-buffer line"});
    expect_true(result.line_handed == c.x_wr, {c.name, ": line handed to memory"});

    // SF row
    write_idx = -1;
    foreach (sfw_set_q[i]) if (sfw_set_q[i] == set) write_idx = i;
    if (c.x_sf_write) begin
      expect_true(write_idx >= 0, {c.name, ": SF row written"});
      if (write_idx >= 0) begin
        sf_entry_t got;
        got = '0;
        for (int w = 0; w < WAYS; w++) begin
          if (sfw_row_q[write_idx][w].state != SF_INVALID &&
              sfw_row_q[write_idx][w].tag == SF_TAG_W'(addr >> SF_SET_W)) begin
            got = sfw_row_q[write_idx][w];
          end
        end
        expect_true(
            got.state == c.x_state && got.presence == c.x_presence &&
                    (c.x_state inside {SF_SHARED, SF_INVALID} ||
                     got.owner == rnf_idx_t'(c.x_owner)),
            $sformatf(
            "%s: SF %s %h %0d, expected %s %h %0d",
            c.name,
            got.state.name(),
            got.presence,
            got.owner,
            c.x_state.name(),
            c.x_presence,
            c.x_owner
            ));
      end
    end else if (!c.result || c.x_sf_kept) begin
      expect_true(write_idx < 0, {c.name, ": SF row unchanged"});
    end
    if (result.sf_lock) begin
      expect_true(c.state != SF_INVALID && !c.late_double ? result.sf_way == way_t'(way) : 1'b1, {
                  c.name, ": hit way locked"});
    end
    degraded_set[set] = 1'b0;
    cfg.bcast_all = 1'b0;
  endtask

  // Direct transfers, exclusives and atomics, expected from the specification

  // Find the entry of a line in the last row written to its set
  function automatic sf_entry_t row_entry_of(input int set, input line_addr_t addr,
                                             output bit written);
    sf_entry_t got;
    got = '0;
    written = 1'b0;
    foreach (sfw_set_q[i]) begin
      if (sfw_set_q[i] == set) begin
        written = 1'b1;
        got = '0;
        for (int w = 0; w < WAYS; w++) begin
          if (sfw_row_q[i][w].state != SF_INVALID &&
              sfw_row_q[i][w].tag == SF_TAG_W'(addr >> SF_SET_W)) begin
            got = sfw_row_q[i][w];
          end
        end
      end
    end
    return got;
  endfunction

  function automatic void expect_entry(input string name, input int set, input line_addr_t addr,
                                       input sf_state_e state, input rnf_vec_t presence,
                                       input int owner);
    sf_entry_t got;
    bit written;
    got = row_entry_of(set, addr, written);
    expect_true(written, {name, ": SF row written"});
    expect_true(
        got.state == state && got.presence == presence &&
                (state inside {SF_SHARED, SF_INVALID} || got.owner == rnf_idx_t'(owner)),
        $sformatf(
        "%s: SF %s %h %0d, expected %s %h %0d",
        name,
        got.state.name(),
        got.presence,
        got.owner,
        state.name(),
        presence,
        owner
        ));
  endfunction

  function automatic pass_req_t next_pass(input pass_req_t p, input pass_out_t prev);
    pass_req_t n;
    n = p;
    n.kind = PASS_RESULT;
    n.ctx = prev.ctx;
    n.has_line = prev.has_line;
    n.line = prev.line;
    n.has_operand = prev.has_operand;
    n.operand_line = prev.operand_line;
    n.snp_valid = 1'b0;
    n.snp = '0;
    n.wdata_valid = 1'b0;
    n.monitor_done = 1'b0;
    n.alu_done = 1'b0;
    return n;
  endfunction

  function automatic snp_result_t fwd_res(input rnf_vec_t kept, input resp_t final_state,
                                          input resp_t fwd_state, input int src);
    snp_result_t r;
    r = '0;
    r.kept = kept;
    r.fwded = 1'b1;
    r.fwd_state = fwd_state;
    r.data_src = rnf_idx_t'(src);
    if (final_state == RESP_SD) begin
      r.sd_kept  = 1'b1;
      r.sd_owner = rnf_idx_t'(src);
    end
    return r;
  endfunction

  function automatic pass_req_t req_of(input int trk, input req_op_e op, input line_addr_t addr,
                                       input int rn, input bit is_rnf);
    pass_req_t p;
    p = mk_pass(PASS_REQUEST, trk, op, addr, rn, is_rnf);
    p.src_id = node_id_t'(32 + rn);
    p.txn_id = txn_id_t'(144 + trk);
    return p;
  endfunction

  task automatic test_dct();
    line_addr_t a;
    pass_req_t p;
    pass_out_t o;
    int set;
    $display("tb_tagpipe: DCT forwarding snoops and their results");
    refill_resources();
    cfg.dct_en = 1'b1;

    // ReadShared of a unique line: SnpSharedFwd, then the requester takes UD_PD
    set = 400;
    a = line_at(set, 7);
    place(set, 3, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(5, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, o);
    expect_true(
        snp_q.size() == 1 && snp_q[0].opcode == SNP_SHARED_FWD && snp_q[0].targets == bit_of(OWN
        ) && snp_q[0].ret_valid && snp_q[0].fwd_nid == p.src_id && snp_q[0].fwd_txn_id == p.txn_id,
        "DCT ReadShared: SnpSharedFwd to the owner with the requester's IDs");
    expect_true(o.direct && o.exp_snoop && o.then_result && mem_q.size() == 0,
                "DCT ReadShared: direct, waits for the snoop, no memory read");
    p = next_pass(p, o);
    p.snp_valid = 1'b1;
    p.snp = fwd_res('0, RESP_I, RESP_UD_PD, OWN);
    run(0, p, o);
    expect_true(
        o.direct && !o.then_compdata && !o.then_comp && !o.then_result &&
                mem_q.size() == 0 && snp_q.size() == 0,
        "DCT ReadShared forwarded: no completion and no memory read");
    expect_entry("DCT ReadShared forwarded UD_PD", set, a, SF_UNIQUE, bit_of(REQ), REQ);

    // ReadClean of an owned-shared line: SnpCleanFwd, the owner keeps SD
    set = 401;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_OWNED, bit_of(OWN) | bit_of(SH1), OWN, a));
    p = req_of(6, REQ_READ_CLEAN, a, REQ, 1);
    run(2, p, o);
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_CLEAN_FWD && snp_q[0].targets == bit_of(
                OWN), "DCT ReadClean owned: SnpCleanFwd to the owner");
    p = next_pass(p, o);
    p.snp_valid = 1'b1;
    p.snp = fwd_res(bit_of(OWN), RESP_SD, RESP_SC, OWN);
    run(0, p, o);
    expect_true(o.direct && !o.then_compdata && mem_q.size() == 0, "DCT ReadClean forwarded SC");
    expect_entry("DCT ReadClean forwarded SC", set, a, SF_OWNED, bit_of(OWN) | bit_of(SH1) | bit_of(
                 REQ), OWN);

    // ReadOnce from an I/O requester: SnpOnceFwd, the owner keeps its copy
    set = 402;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(7, REQ_READ_ONCE, a, 2, 0);
    run(2, p, o);
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_ONCE_FWD, "DCT ReadOnce: SnpOnceFwd");
    p = next_pass(p, o);
    p.snp_valid = 1'b1;
    p.snp = fwd_res(bit_of(OWN), RESP_UC, RESP_I, OWN);
    run(0, p, o);
    expect_true(o.direct && !o.then_compdata && mem_q.size() == 0, "DCT ReadOnce forwarded");
    begin
      bit written;
      sf_entry_t unused;
      unused = row_entry_of(set, a, written);
      expect_true(!written, "DCT ReadOnce forwarded: SF row unchanged");
    end

    // ReadUnique forwards only from a sole other holder
    set = 403;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(8, REQ_READ_UNIQUE, a, REQ, 1);
    run(2, p, o);
    expect_true(
        snp_q.size() == 1 && snp_q[0].opcode == SNP_UNIQUE_FWD && snp_q[0].targets == bit_of(OWN
        ) && mem_q.size() == 0 && o.direct,
        "DCT ReadUnique sole owner: SnpUniqueFwd, no memory read");
    p = next_pass(p, o);
    p.snp_valid = 1'b1;
    p.snp = fwd_res('0, RESP_I, RESP_UC, OWN);
    run(0, p, o);
    expect_true(o.direct && !o.then_compdata, "DCT ReadUnique forwarded UC");
    expect_entry("DCT ReadUnique forwarded", set, a, SF_UNIQUE, bit_of(REQ), REQ);

    set = 404;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_OWNED, bit_of(OWN) | bit_of(SH1), OWN, a));
    p = req_of(9, REQ_READ_UNIQUE, a, REQ, 1);
    run(2, p, o);
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_UNIQUE && !o.direct,
                "DCT ReadUnique with a sharer: plain SnpUnique");

    // Not forwarded: SnpResp I gives the flow's memory read and CompData
    set = 405;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(10, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, o);
    p = next_pass(p, o);
    p.snp_valid = 1'b1;
    p.snp = '0;
    run(0, p, o);
    expect_true(
        !o.direct && o.then_compdata && o.resp == RESP_UC && mem_q.size() == 1 &&
                !mem_q[0].write && !mem_q[0].direct,
        "DCT ReadShared not forwarded: memory read and CompData UC");

    // An exclusive load and a degraded set never forward
    set = 406;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(11, REQ_READ_SHARED, a, REQ, 1);
    p.excl = 1'b1;
    run(2, p, o);
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_SHARED && !o.direct,
                "DCT exclusive load: plain SnpShared");
    set = 407;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    degraded_set[set] = 1'b1;
    p = req_of(12, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, o);
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_CLEAN && !o.direct,
                "DCT degraded set: broadcast SnpClean");
    degraded_set[set] = 1'b0;

    // A forwarded flag on the answer to a plain snoop is ignored
    cfg.dct_en = 1'b0;
    set = 408;
    a = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(13, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, o);
    p = next_pass(p, o);
    p.snp_valid = 1'b1;
    p.snp = fwd_res('0, RESP_I, RESP_UD_PD, OWN);
    run(0, p, o);
    expect_true(!o.direct && o.then_compdata && mem_q.size() == 1,
                "plain snoop answered with a forwarded flag: served by the slice");
  endtask

  task automatic test_dmt_dwt();
    line_addr_t a;
    pass_req_t p;
    pass_out_t o;
    int set;
    $display("tb_tagpipe: DMT reads and DWT writes");
    refill_resources();
    cfg.dmt_en = 1'b1;
    cfg.dwt_en = 1'b1;

    // ReadShared miss: memory sends UC to the requester
    set = 410;
    a = line_at(set, 7);
    place(set, 0, '0);
    p = req_of(13, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, o);
    expect_true(
        mem_q.size() == 1 && !mem_q[0].write && mem_q[0].direct &&
                mem_q[0].return_nid == p.src_id && mem_q[0].return_txn_id == p.txn_id &&
                mem_q[0].trk == p.trk,
        "DMT ReadShared miss: direct read with the requester's IDs");
    expect_true(
        o.direct && o.exp_mem && !o.then_compdata && !o.then_result && !o.has_line &&
                take_q.size() == 0,
        "DMT ReadShared miss: no completion and no line");
    expect_entry("DMT ReadShared miss", set, a, SF_UNIQUE, bit_of(REQ), REQ);

    // ReadOnce from an I/O requester with sharers: grant I, direct
    set = 411;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_SHARED, bit_of(SH1), 0, a));
    p = req_of(14, REQ_READ_ONCE, a, 2, 0);
    run(2, p, o);
    expect_true(mem_q.size() == 1 && mem_q[0].direct && o.direct && !o.then_compdata,
                "DMT ReadOnce: direct read");

    // ReadClean of a shared line grants SC, so the slice sends the data
    set = 412;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_SHARED, bit_of(SH1), 0, a));
    p = req_of(15, REQ_READ_CLEAN, a, REQ, 1);
    run(2, p, o);
    expect_true(
        mem_q.size() == 1 && !mem_q[0].direct && !o.direct && o.then_compdata && o.resp == RESP_SC,
        "DMT ReadClean shared: not direct");

    // After an owner answered without data
    set = 413;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(16, REQ_READ_CLEAN, a, REQ, 1);
    run(2, p, o);
    expect_true(mem_q.size() == 0 && !o.direct, "DMT ReadClean unique: snoop first");
    p = next_pass(p, o);
    p.snp_valid = 1'b1;
    p.snp = '0;
    run(0, p, o);
    expect_true(mem_q.size() == 1 && mem_q[0].direct && o.direct && !o.then_compdata,
                "DMT after SnpResp I: direct read");

    // An exclusive load is never direct
    set = 414;
    a   = line_at(set, 7);
    place(set, 0, '0);
    p = req_of(17, REQ_READ_SHARED, a, REQ, 1);
    p.excl = 1'b1;
    run(2, p, o);
    expect_true(
        mem_q.size() == 1 && !mem_q[0].direct && o.then_compdata &&
                o.resp_err == RESP_ERR_EXOK && mon_q.size() == 1 &&
                mon_q[0].op == MONITOR_EXCL_READ && mon_q[0].slot == {rnf_idx_t'(REQ), 1'b0},
        "exclusive load: no DMT, EXOK and the slot set");

    // WriteUniqueFull with no holder: memory takes the data, Comp after memory's Comp
    set = 415;
    a   = line_at(set, 7);
    place(set, 0, '0);
    p = req_of(18, REQ_WRITE_UNIQUE_FULL, a, 2, 0);
    run(2, p, o);
    expect_true(
        mem_q.size() == 1 && mem_q[0].write && mem_q[0].full && mem_q[0].direct &&
                mem_q[0].return_nid == p.src_id && mem_q[0].return_txn_id == p.txn_id,
        "DWT WriteUniqueFull: direct full write with the requester's IDs");
    expect_true(
        o.dwt && o.exp_mem && !o.send_dbid && !o.exp_wdata && o.then_comp &&
                o.resp == RESP_I && take_q.size() == 0,
        "DWT WriteUniqueFull: no DBIDResp, Comp after memory");
    expect_true(mon_q.size() == 1 && mon_q[0].op == MONITOR_CLEAR, "DWT store clears the monitor");

    // WriteUniquePtl with sharers and no owner: snoop, then Comp from the result pass
    set = 416;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_SHARED, bit_of(SH1) | bit_of(SH2), 0, a));
    p = req_of(19, REQ_WRITE_UNIQUE_PTL, a, 2, 0);
    run(2, p, o);
    expect_true(mem_q.size() == 1 && mem_q[0].write && !mem_q[0].full && mem_q[0].direct,
                "DWT WriteUniquePtl: direct partial write");
    expect_true(
        snp_q.size() == 1 && snp_q[0].opcode == SNP_CLEAN_INVALID && snp_q[0].targets == (bit_of(SH1
        ) | bit_of(SH2)) && o.dwt && o.exp_mem && o.exp_snoop && o.then_result && !o.send_dbid,
        "DWT WriteUniquePtl: SnpCleanInvalid to the sharers");
    p = next_pass(p, o);
    p.snp_valid = 1'b1;
    p.snp = '0;
    run(0, p, o);
    expect_true(o.then_comp && o.dwt && !o.exp_mem && mem_q.size() == 0,
                "DWT WriteUniquePtl result: Comp, no second write");
    expect_entry("DWT WriteUniquePtl result", set, a, SF_INVALID, '0, 0);

    // WriteUniquePtl with an owner listed is not direct
    set = 417;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(20, REQ_WRITE_UNIQUE_PTL, a, 2, 0);
    run(2, p, o);
    expect_true(!o.dwt && o.send_dbid && mem_q.size() == 0,
                "DWT WriteUniquePtl with owner: not direct");
    cfg.dmt_en = 1'b0;
    cfg.dwt_en = 1'b0;
  endtask

  task automatic test_exclusive();
    line_addr_t a;
    pass_req_t p;
    pass_req_t first;
    pass_out_t o;
    int set;
    $display("tb_tagpipe: exclusive stores and monitor clears");
    refill_resources();

    // CleanUnique exclusive: ask the monitor, then pass
    set = 420;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_SHARED, bit_of(REQ) | bit_of(SH1), 0, a));
    first = req_of(21, REQ_CLEAN_UNIQUE, a, REQ, 1);
    first.excl = 1'b1;
    first.lpid = 1'b1;
    run(2, first, o);
    expect_true(
        o.exp_monitor && !o.then_comp && !o.then_result && snp_q.size() == 0 &&
                mon_q.size() == 1 && mon_q[0].op == MONITOR_EXCL_STORE &&
                mon_q[0].slot == {rnf_idx_t'(REQ), 1'b1} && mon_q[0].addr == a &&
                mon_q[0].trk == first.trk,
        "exclusive CleanUnique: EXCL_STORE only");
    p = first;
    p.monitor_done = 1'b1;
    p.exok = 1'b1;
    run(2, p, o);
    expect_true(
        snp_q.size() == 1 && snp_q[0].opcode == SNP_CLEAN_INVALID && snp_q[0].targets == bit_of(SH1
        ) && o.then_result && mon_q.size() == 0, "exclusive CleanUnique passed: snoop the sharer");
    p = next_pass(p, o);
    p.snp_valid = 1'b1;
    p.snp = '0;
    run(0, p, o);
    expect_true(o.then_comp && o.resp == RESP_UC && o.resp_err == RESP_ERR_EXOK,
                "exclusive CleanUnique passed: Comp UC with EXOK");
    expect_entry("exclusive CleanUnique passed", set, a, SF_UNIQUE, bit_of(REQ), REQ);

    // Failed: Comp SC with OK, no snoop, no SF change
    p = first;
    p.monitor_done = 1'b1;
    p.exok = 1'b0;
    place(set, 0, entry_of(SF_SHARED, bit_of(REQ) | bit_of(SH1), 0, a));
    run(2, p, o);
    expect_true(
        o.then_comp && o.resp == RESP_SC && o.resp_err == RESP_ERR_OK &&
                snp_q.size() == 0 && sfw_set_q.size() == 0 && mon_q.size() == 0,
        "exclusive CleanUnique failed: Comp SC, nothing changed");

    // WriteNoSnpFull exclusive failed: CompDBIDResp OK, the data is dropped
    set = 421;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_SHARED, bit_of(SH1), 0, a));
    p = req_of(22, REQ_WRITE_NO_SNP_FULL, a, REQ, 1);
    p.excl = 1'b1;
    p.monitor_done = 1'b1;
    run(2, p, o);
    expect_true(
        o.send_dbid && o.dbid_op == RSP_COMP_DBID_RESP && o.resp_err == RESP_ERR_OK &&
                o.exp_wdata && snp_q.size() == 0 && mon_q.size() == 0,
        "exclusive WriteNoSnp failed: CompDBIDResp OK, no snoop");
    p = next_pass(p, o);
    p.wdata_valid = 1'b1;
    p.wdata.resp = RESP_I;
    run(0, p, o);
    expect_true(mem_q.size() == 0 && dcmd_q.size() == 0 && !o.then_comp && !o.then_compdata,
                "exclusive WriteNoSnp failed: nothing written");

    // Passed: CompDBIDResp with EXOK
    p = req_of(23, REQ_WRITE_NO_SNP_FULL, a, REQ, 1);
    p.excl = 1'b1;
    p.monitor_done = 1'b1;
    p.exok = 1'b1;
    run(2, p, o);
    expect_true(o.send_dbid && o.resp_err == RESP_ERR_EXOK && snp_q.size() == 1,
                "exclusive WriteNoSnp passed: CompDBIDResp EXOK, sharers snooped");

    // Stores and unique grants empty the line's slots
    set = 422;
    a   = line_at(set, 7);
    place(set, 0, '0);
    p = req_of(24, REQ_READ_UNIQUE, a, REQ, 1);
    run(2, p, o);
    expect_true(mon_q.size() == 1 && mon_q[0].op == MONITOR_CLEAR && mon_q[0].addr == a,
                "ReadUnique clears the monitor");
    set = 423;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_SHARED, bit_of(REQ), 0, a));
    p = req_of(25, REQ_MAKE_UNIQUE, a, REQ, 1);
    run(2, p, o);
    expect_true(mon_q.size() == 1 && mon_q[0].op == MONITOR_CLEAR, "MakeUnique clears the monitor");
    set = 424;
    a   = line_at(set, 7);
    place(set, 0, '0);
    p = req_of(26, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, o);
    if (o.then_compdata && o.resp == RESP_UC) begin
      expect_true(mon_q.size() == 1 && mon_q[0].op == MONITOR_UNIQUE_GRANT && mon_q[0].addr == a,
                  "ReadShared granted UC empties the other slots");
    end else begin
      expect_true(mon_q.size() == 0, "ReadShared leaves the monitor alone");
    end
    p = req_of(27, REQ_WRITE_BACK_FULL, a, REQ, 1);
    run(2, p, o);
    expect_true(mon_q.size() == 0, "WriteBack leaves the monitor alone");
  endtask

  // Stash requests, expected from the specification's stash flows

  localparam int TGT = 20;
  localparam int RNF_BASE = 32;

  function automatic pass_req_t stash_req(input int trk, input req_op_e op, input line_addr_t addr,
                                          input int target);
    pass_req_t p;
    p = req_of(trk, op, addr, REQ, 1);
    p.exp_comp_ack = 1'b0;
    p.stash_nid = node_id_t'(RNF_BASE + target);
    p.stash_nid_valid = 1'b1;
    return p;
  endfunction

  function automatic snp_result_t stash_answer(input bit pull, input bit keeps);
    snp_result_t r;
    r = '0;
    r.data_pull = pull;
    r.kept = keeps ? bit_of(TGT) : '0;
    return r;
  endfunction

  function automatic void expect_stash_snoop(input snp_op_e op, input pass_out_t o,
                                             input string what);
    expect_true(snp_q.size() == 1, {what, ": one snoop"});
    if (snp_q.size() == 1) begin
      expect_true(snp_q[0].opcode == op && snp_q[0].targets == bit_of(TGT) && !snp_q[0].ret_valid,
                  $sformatf(
                  "%s: snoop %s to %h, expected %s to the target",
                  what,
                  snp_q[0].opcode.name(),
                  snp_q[0].targets,
                  op.name()
                  ));
    end
    expect_true(o.then_result && o.exp_snoop && !o.to_stash, {what, ": waits for the answer"});
  endfunction

  function automatic void expect_pull(input pass_out_t o, input resp_t resp, input bit read,
                                      input string what);
    expect_true(o.then_compdata && o.to_stash && o.resp == resp, $sformatf(
                "%s: CompData %0d to the target, expected %0d", what, o.resp, resp));
    expect_true(mem_q.size() == int'(read) && (!read || !mem_q[0].write), {
                what, read ? ": line read again" : ": no memory command"});
    expect_true(snp_q.size() == 0 && !o.comp_now, {what, ": nothing else sent"});
  endfunction

  function automatic void expect_unchanged(input int set, input line_addr_t addr,
                                           input string what);
    bit written;
    sf_entry_t got;
    got = row_entry_of(set, addr, written);
    expect_true(!written, {what, ": SF row unchanged"});
  endfunction

  task automatic test_stash();
    line_addr_t a;
    pass_req_t p;
    pass_out_t o;
    pass_out_t req_o;
    pass_out_t data_o;
    int set;
    $display("tb_tagpipe: stash requests");
    refill_resources();
    cfg.rnf_base = node_id_t'(RNF_BASE);
    cfg.stash_en = '1;
    slc_group(ALLOC_ALL, '0);

    // WriteUniqueFullStash, SF miss: the target is listed at the request pass
    set = 470;
    a   = line_at(set, 7);
    place(set, 0, '0);
    slc_mem[slc_set_of(a)] = '0;
    p = stash_req(3, REQ_WRITE_UNIQUE_FULL_STASH, a, TGT);
    run(2, p, req_o);
    expect_true(
        req_o.send_dbid && req_o.exp_wdata && req_o.then_result && !req_o.comp_now &&
                snp_q.size() == 0 && mem_q.size() == 0 && !req_o.dwt,
        "WriteUniqueFullStash: CompDBIDResp, no snoop");
    expect_entry("WriteUniqueFullStash request", set, a, SF_SHARED, bit_of(TGT), 0);
    run_result(p, req_o, 1'b0, '0, 1'b1, RESP_I, data_o);
    expect_stash_snoop(SNP_UNIQUE_STASH, data_o, "WriteUniqueFullStash data");
    expect_true(mem_q.size() == 0 && data_o.has_line, "WriteUniqueFullStash data: line kept");

    // Pull: UD_PD to the target, which becomes the only holder and owner
    run_result(p, data_o, 1'b1, stash_answer(1'b1, 1'b0), 1'b0, RESP_I, o);
    expect_pull(o, RESP_UD_PD, 1'b0, "WriteUniqueFullStash pull");
    expect_entry("WriteUniqueFullStash pull", set, a, SF_UNIQUE, bit_of(TGT), TGT);

    // Refusal: the dirty line goes to memory, the target leaves the SF
    run_result(p, data_o, 1'b1, stash_answer(1'b0, 1'b0), 1'b0, RESP_I, o);
    expect_true(
        mem_q.size() == 1 && mem_q[0].write && mem_q[0].full && o.line_handed &&
                !o.then_result && !o.then_compdata && !o.then_comp && !o.to_stash,
        "WriteUniqueFullStash refusal: full write to memory, then retire");
    expect_entry("WriteUniqueFullStash refusal", set, a, SF_INVALID, '0, 0);

    // Refusal under victim-only: allocated like copy-back data, memory not written
    slc_group(ALLOC_VICTIM, '1);
    run_result(p, data_o, 1'b1, stash_answer(1'b0, 1'b0), 1'b0, RESP_I, o);
    expect_true(mem_q.size() == 0 && dcmd_q.size() == 1 && dcmd_q[0].op == SLC_DCMD_WRITE,
                "WriteUniqueFullStash refusal, victim-only: SLC WRITE");
    slc_group(ALLOC_ALL, '0);

    // WriteUniqueFullStash with an owner: SnpMakeInvalid first, the target listed beside it
    set = 471;
    a   = line_at(set, 7);
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    slc_mem[slc_set_of(a)] = '0;
    p = stash_req(4, REQ_WRITE_UNIQUE_FULL_STASH, a, TGT);
    run(2, p, req_o);
    expect_true(
        snp_q.size() == 1 && snp_q[0].opcode == SNP_MAKE_INVALID && snp_q[0].targets == bit_of(OWN),
        "WriteUniqueFullStash with owner: SnpMakeInvalid to the owner");
    expect_entry("WriteUniqueFullStash with owner", set, a, SF_OWNED, bit_of(OWN) | bit_of(TGT),
                 OWN);
    run_result(p, req_o, 1'b1, '0, 1'b1, RESP_I, data_o);
    expect_stash_snoop(SNP_UNIQUE_STASH, data_o, "WriteUniqueFullStash with owner, data");
    expect_entry("WriteUniqueFullStash with owner, data", set, a, SF_SHARED, bit_of(TGT), 0);

    // Target not valid: served as WriteUniqueFull, and allocated like copy-back data
    cfg.stash_en = '1;
    cfg.stash_en[TGT] = 1'b0;
    slc_group(ALLOC_VICTIM, '1);
    set = 472;
    a   = line_at(set, 7);
    place(set, 0, '0);
    slc_mem[slc_set_of(a)] = '0;
    p = stash_req(5, REQ_WRITE_UNIQUE_FULL_STASH, a, TGT);
    run(2, p, req_o);
    expect_unchanged(set, a, "WriteUniqueFullStash, target off");
    run_result(p, req_o, 1'b0, '0, 1'b1, RESP_I, o);
    expect_true(
        snp_q.size() == 0 && mem_q.size() == 0 && dcmd_q.size() == 1 &&
                    dcmd_q[0].op == SLC_DCMD_WRITE && !o.then_result,
        "WriteUniqueFullStash, target off: SLC WRITE under victim-only, no stash snoop");
    cfg.stash_en = '1;
    slc_group(ALLOC_ALL, '0);

    // WriteUniquePtlStash with no dirty snoop data: the rest of the line comes from memory
    set = 473;
    a   = line_at(set, 7);
    place(set, 0, '0);
    slc_mem[slc_set_of(a)] = '0;
    p = stash_req(6, REQ_WRITE_UNIQUE_PTL_STASH, a, TGT);
    run(2, p, req_o);
    expect_true(req_o.send_dbid && !req_o.dwt, "WriteUniquePtlStash: CompDBIDResp");
    run_result(p, req_o, 1'b0, '0, 1'b1, RESP_I, data_o);
    expect_stash_snoop(SNP_UNIQUE_STASH, data_o, "WriteUniquePtlStash data");
    expect_true(mem_q.size() == 1 && !mem_q[0].write && data_o.exp_mem && data_o.has_line,
                "WriteUniquePtlStash data: memory read into the write line");
    run_result(p, data_o, 1'b1, stash_answer(1'b1, 1'b0), 1'b0, RESP_I, o);
    expect_pull(o, RESP_UD_PD, 1'b0, "WriteUniquePtlStash pull");

    // WriteUniquePtlStash with dirty snoop data merged: no memory read
    set = 474;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    slc_mem[slc_set_of(a)] = '0;
    p = stash_req(7, REQ_WRITE_UNIQUE_PTL_STASH, a, TGT);
    run(2, p, req_o);
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_CLEAN_INVALID,
                "WriteUniquePtlStash with owner: SnpCleanInvalid");
    run_result(p, req_o, 1'b1, snp_res('0, 1'b1, 1'b1, RESP_I_PD, OWN), 1'b1, RESP_I, data_o);
    expect_stash_snoop(SNP_UNIQUE_STASH, data_o, "WriteUniquePtlStash dirty data");
    expect_true(mem_q.size() == 0, "WriteUniquePtlStash dirty data: no memory command");

    // StashOnceShared, no holder: Comp at once and a memory read, then the offer
    set = 475;
    a   = line_at(set, 7);
    place(set, 0, '0);
    slc_mem[slc_set_of(a)] = '0;
    p = stash_req(8, REQ_STASH_ONCE_SHARED, a, TGT);
    run(2, p, req_o);
    expect_true(
        req_o.comp_now && req_o.resp == RESP_I && req_o.resp_err == RESP_ERR_OK &&
            !req_o.send_dbid && snp_q.size() == 0 && mem_q.size() == 1 && !mem_q[0].write &&
            req_o.then_result && req_o.exp_mem && req_o.has_line,
        "StashOnceShared: Comp I at once, memory read");
    expect_entry("StashOnceShared request", set, a, SF_SHARED, bit_of(TGT), 0);
    run_result(p, req_o, 1'b0, '0, 1'b0, RESP_I, data_o);
    expect_stash_snoop(SNP_STASH_SHARED, data_o, "StashOnceShared offer");
    expect_true(mem_q.size() == 0 && !data_o.comp_now, "StashOnceShared offer: nothing else");
    run_result(p, data_o, 1'b1, stash_answer(1'b1, 1'b0), 1'b0, RESP_I, o);
    expect_pull(o, RESP_UC, 1'b0, "StashOnceShared pull");
    expect_entry("StashOnceShared pull", set, a, SF_UNIQUE, bit_of(TGT), TGT);

    // Refusal under policy none: the target leaves the SF and the entry retires
    run_result(p, data_o, 1'b1, stash_answer(1'b0, 1'b0), 1'b0, RESP_I, o);
    expect_true(
        mem_q.size() == 0 && dcmd_q.size() == 0 && !o.then_result && !o.then_compdata &&
            !o.then_comp,
        "StashOnceShared refusal: retire");
    expect_entry("StashOnceShared refusal", set, a, SF_INVALID, '0, 0);

    // Refusal where the group keeps clean copy-back data: the line read is allocated
    slc_group(ALLOC_VICTIM, '1);
    run_result(p, data_o, 1'b1, stash_answer(1'b0, 1'b0), 1'b0, RESP_I, o);
    expect_true(
        dcmd_q.size() == 1 && dcmd_q[0].op == SLC_DCMD_WRITE && !o.then_result &&
            !o.then_compdata && !o.then_comp && mem_q.size() == 0,
        "StashOnceShared refusal, victim-only: clean line allocated");
    slc_group(ALLOC_ALL, '0);

    // An SLC hit is read on a pull, not before the offer
    set = 480;
    a   = line_at(set, 7);
    place(set, 0, '0);
    slc_mem[slc_set_of(a)] = '0;
    slc_mem[slc_set_of(a)][4] = slc_line(a, 1'b1, '0);
    p = stash_req(14, REQ_STASH_ONCE_SHARED, a, TGT);
    run(2, p, req_o);
    expect_true(req_o.comp_now && mem_q.size() == 0 && dcmd_q.size() == 0 && snp_q.size() == 0,
                "StashOnceShared SLC hit: Comp at once, nothing read");
    run_result(p, req_o, 1'b0, '0, 1'b0, RESP_I, data_o);
    expect_stash_snoop(SNP_STASH_SHARED, data_o, "StashOnceShared SLC hit, offer");
    run_result(p, data_o, 1'b1, stash_answer(1'b1, 1'b0), 1'b0, RESP_I, o);
    expect_pull(o, RESP_UC, 1'b0, "StashOnceShared SLC hit, pull");
    expect_true(dcmd_q.size() == 1 && dcmd_q[0].op == SLC_DCMD_READ && o.exp_slc,
                "StashOnceShared SLC hit, pull: SLC READ");

    // StashOnceShared with an owner that passes dirty data: memory takes it before the offer
    set = 476;
    a   = line_at(set, 7);
    place(set, 1, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    slc_mem[slc_set_of(a)] = '0;
    p = stash_req(9, REQ_STASH_ONCE_SHARED, a, TGT);
    run(2, p, req_o);
    expect_true(
        req_o.comp_now && snp_q.size() == 1 && snp_q[0].opcode == SNP_SHARED &&
                snp_q[0].targets == bit_of(
        OWN) && snp_q[0].ret_valid && snp_q[0].ret_rn == rnf_idx_t'(OWN),
        "StashOnceShared with owner: Comp at once, SnpShared to the owner");
    expect_entry("StashOnceShared with owner", set, a, SF_OWNED, bit_of(OWN) | bit_of(TGT), OWN);
    run_result(p, req_o, 1'b1, snp_res('0, 1'b1, 1'b1, RESP_I_PD, OWN), 1'b0, RESP_I, data_o);
    expect_stash_snoop(SNP_STASH_SHARED, data_o, "StashOnceShared dirty data");
    expect_true(mem_q.size() == 1 && mem_q[0].write && mem_q[0].full && data_o.line_handed,
                "StashOnceShared dirty data: written to memory");
    expect_entry("StashOnceShared dirty data", set, a, SF_UNIQUE, bit_of(TGT), TGT);
    run_result(p, data_o, 1'b1, stash_answer(1'b1, 1'b0), 1'b0, RESP_I, o);
    expect_pull(o, RESP_UC, 1'b1, "StashOnceShared dirty data, pull");

    // StashOnceUnique: every holder but the target gets SnpUnique
    set = 477;
    a   = line_at(set, 7);
    place(set, 3, entry_of(SF_SHARED, bit_of(SH1) | bit_of(TGT), 0, a));
    slc_mem[slc_set_of(a)] = '0;
    p = stash_req(10, REQ_STASH_ONCE_UNIQUE, a, TGT);
    run(2, p, req_o);
    expect_true(
        req_o.comp_now && snp_q.size() == 1 && snp_q[0].opcode == SNP_UNIQUE &&
                snp_q[0].targets == bit_of(
        SH1) && mem_q.size() == 0,
        "StashOnceUnique: SnpUnique to the other sharer, no memory read yet");
    expect_unchanged(set, a, "StashOnceUnique request");
    run_result(p, req_o, 1'b1, '0, 1'b0, RESP_I, o);
    expect_true(snp_q.size() == 0 && mem_q.size() == 1 && !mem_q[0].write && o.then_result,
                "StashOnceUnique: memory read once the sharer has answered");
    expect_entry("StashOnceUnique result", set, a, SF_UNIQUE, bit_of(TGT), TGT);
    run_result(p, o, 1'b0, '0, 1'b0, RESP_I, data_o);
    expect_stash_snoop(SNP_STASH_UNIQUE, data_o, "StashOnceUnique offer");
    run_result(p, data_o, 1'b1, stash_answer(1'b1, 1'b0), 1'b0, RESP_I, o);
    expect_pull(o, RESP_UC, 1'b0, "StashOnceUnique pull");

    // A target that holds the line refuses and keeps its listing
    run_result(p, data_o, 1'b1, stash_answer(1'b0, 1'b1), 1'b0, RESP_I, o);
    expect_true(!o.then_result && !o.then_compdata && !o.then_comp && mem_q.size() == 0,
                "StashOnceUnique refusal by a holder: retire");
    expect_unchanged(set, a, "StashOnceUnique refusal by a holder");
    expect_true(dcmd_q.size() == 0, "StashOnceUnique refusal by a holder: nothing allocated");

    // StashOnceShared naming its own requester: Comp, no snoop
    set = 478;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = stash_req(11, REQ_STASH_ONCE_SHARED, a, REQ);
    run(2, p, o);
    expect_true(
        o.then_comp && !o.comp_now && o.resp == RESP_I && snp_q.size() == 0 && mem_q.size() == 0,
        "StashOnceShared to its requester: Comp I only");
    expect_unchanged(set, a, "StashOnceShared to its requester");

    // StashOnceUnique from a requester listed as owner: the stale listing goes, the target stays
    p = stash_req(12, REQ_STASH_ONCE_UNIQUE, a, TGT);
    p.rn = rn_idx_t'(OWN);
    p.src_id = node_id_t'(RNF_BASE + OWN);
    run(2, p, o);
    expect_true(o.comp_now && snp_q.size() == 0 && mem_q.size() == 1 && o.then_result,
                "StashOnceUnique from the owner: Comp at once, memory read, no snoop");
    expect_entry("StashOnceUnique from the owner", set, a, SF_SHARED, bit_of(TGT), 0);

    // Degraded set: every other RN-F but the target and the requester is snooped first
    set = 481;
    a   = line_at(set, 7);
    place(set, 0, '0);
    slc_mem[slc_set_of(a)] = '0;
    degraded_set[set] = 1'b1;
    p = stash_req(15, REQ_STASH_ONCE_SHARED, a, TGT);
    run(2, p, req_o);
    expect_true(
        req_o.comp_now && snp_q.size() == 1 && snp_q[0].opcode == SNP_CLEAN &&
            snp_q[0].targets == ~(bit_of(
        TGT) | bit_of(REQ)) && snp_q[0].ret_all && mem_q.size() == 0,
        "StashOnceShared in a degraded set: SnpClean to every other RN-F, no memory read");
    run_result(p, req_o, 1'b1, '0, 1'b0, RESP_I, o);
    expect_true(mem_q.size() == 1 && !mem_q[0].write && snp_q.size() == 0 && o.then_result,
                "StashOnceShared in a degraded set: memory read after the gather");
    p.ctx = o.ctx;
    run_result(p, o, 1'b0, '0, 1'b0, RESP_I, data_o);
    expect_stash_snoop(SNP_STASH_SHARED, data_o, "StashOnceShared in a degraded set, offer");
    degraded_set[set] = 1'b0;

    // WriteUniquePtlStash hitting the SLC: the partial write merges there, and a pull reads it back
    set = 482;
    a = line_at(set, 7);
    place(set, 0, '0);
    slc_mem[slc_set_of(a)] = '0;
    slc_mem[slc_set_of(a)][6] = slc_line(a, 1'b0, '0);
    p = stash_req(16, REQ_WRITE_UNIQUE_PTL_STASH, a, TGT);
    run(2, p, req_o);
    run_result(p, req_o, 1'b0, '0, 1'b1, RESP_I, data_o);
    expect_stash_snoop(SNP_UNIQUE_STASH, data_o, "WriteUniquePtlStash SLC hit");
    expect_true(
        mem_q.size() == 0 && dcmd_q.size() == 1 && dcmd_q[0].op == SLC_DCMD_WRITE && data_o.exp_slc,
        "WriteUniquePtlStash SLC hit: partial write into the SLC line");
    run_result(p, data_o, 1'b1, stash_answer(1'b1, 1'b0), 1'b0, RESP_I, o);
    expect_pull(o, RESP_UD_PD, 1'b0, "WriteUniquePtlStash SLC hit, pull");
    expect_true(dcmd_q.size() == 1 && dcmd_q[0].op == SLC_DCMD_READ,
                "WriteUniquePtlStash SLC hit, pull: merged line read from the SLC");

    // StashOnceShared without a valid target on an SLC miss: memory data kept as clean
    slc_group(ALLOC_VICTIM, '1);
    set = 479;
    a   = line_at(set, 7);
    place(set, 0, '0);
    slc_mem[slc_set_of(a)] = '0;
    p = stash_req(13, REQ_STASH_ONCE_SHARED, a, TGT);
    p.stash_nid_valid = 1'b0;
    run(2, p, req_o);
    expect_true(
        req_o.comp_now && req_o.then_result && mem_q.size() == 1 && !mem_q[0].write &&
                    snp_q.size() == 0,
        "StashOnceShared, no target: Comp at once and a memory read");
    expect_unchanged(set, a, "StashOnceShared, no target");
    run_result(p, req_o, 1'b0, '0, 1'b0, RESP_I, o);
    expect_true(
        dcmd_q.size() == 1 && dcmd_q[0].op == SLC_DCMD_WRITE && !o.then_result &&
                    !o.then_comp && !o.comp_now,
        "StashOnceShared, no target: clean line allocated");
    slc_group(ALLOC_ALL, '0);
    cfg.stash_en = '0;
    cfg.rnf_base = '0;
  endtask

  // Partial snoop data from an owner in UDP: the line is completed before the flow goes on
  function automatic snp_result_t ptl_res(input rnf_vec_t kept, input resp_t resp);
    snp_result_t r;
    r = snp_res(kept, 1'b1, resp[2], resp, OWN);
    r.data_ptl = 1'b1;
    return r;
  endfunction

  // The tracker marks the snoop result valid only in the pass right after the snoop, and keeps
  // it for the later passes
  task automatic partial_step(input pass_req_t first, input pass_out_t prev, input snp_result_t snp,
                              output pass_out_t result);
    run_result(first, prev, !prev.ctx.completed, snp, 1'b0, RESP_I, result);
  endtask

  task automatic test_partial();
    line_addr_t a;
    pass_req_t p;
    pass_out_t first;
    pass_out_t done;
    pass_out_t o;
    snp_result_t snp;
    int set;
    bit written;
    sf_entry_t got;
    $display("tb_tagpipe: partial snoop data from an owner in UDP");
    refill_resources();
    cfg.dmt_en = 1'b1;
    slc_group(ALLOC_NONE, '1);

    // ReadOnce, SLC miss: memory completes the line, then CompData I with the owner kept
    set = 490;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(20, REQ_READ_ONCE, a, REQ, 1);
    run(2, p, first);
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_ONCE && snp_q[0].ret_valid,
                "ReadOnce UDP: SnpOnce to the owner with RetToSrc");
    snp = ptl_res(bit_of(OWN), RESP_UC);
    partial_step(p, first, snp, o);
    expect_true(
        mem_q.size() == 1 && !mem_q[0].write && !mem_q[0].direct && o.exp_mem &&
                o.then_result && !o.then_compdata,
        "ReadOnce UDP miss: memory read into the line, not DMT, then a result pass");
    got = row_entry_of(set, a, written);
    expect_true(!written, "ReadOnce UDP miss: SF row unchanged while completing");
    partial_step(p, o, snp, done);
    expect_true(
        done.then_compdata && done.resp == RESP_I && mem_q.size() == 0 && dcmd_q.size() == 0,
        "ReadOnce UDP miss: CompData I from the completed line");
    got = row_entry_of(set, a, written);
    expect_true(!written, "ReadOnce UDP miss: owner stays listed");

    // ReadOnce, SLC hit: the snoop bytes are merged into the SLC line, which is read back
    set = 491;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    slc_mem[slc_set_of(a)][4] = slc_line(a, 1'b0, '0);
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(21, REQ_READ_ONCE, a, REQ, 1);
    run(2, p, first);
    partial_step(p, first, snp, o);
    expect_true(mem_q.size() == 0 && o.then_result && !o.then_compdata,
                "ReadOnce UDP hit: no memory command, then a result pass");
    expect_cmd(0, SLC_DCMD_WRITE, 4, a, 1'b1, first.line, "ReadOnce UDP hit merge");
    partial_step(p, o, snp, done);
    expect_true(done.then_compdata && done.resp == RESP_I && done.exp_slc && mem_q.size() == 0,
                "ReadOnce UDP hit: CompData I after an SLC read");
    expect_cmd(0, SLC_DCMD_READ, 4, a, 1'b1, first.line, "ReadOnce UDP hit read back");

    // ReadClean, SLC miss: the snoop bytes go home first, then a memory read and CompData UC
    set = 492;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(22, REQ_READ_CLEAN, a, REQ, 1);
    run(2, p, first);
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_CLEAN, "ReadClean UDP: SnpClean");
    snp = ptl_res('0, RESP_I_PD);
    partial_step(p, first, snp, o);
    expect_true(
        mem_q.size() == 1 && mem_q[0].write && !mem_q[0].full && o.then_result && !o.then_compdata,
        "ReadClean UDP miss: partial memory write of the snoop bytes");
    partial_step(p, o, snp, done);
    expect_true(
        mem_q.size() == 1 && !mem_q[0].write && !mem_q[0].direct && done.then_compdata &&
                done.resp == RESP_UC,
        "ReadClean UDP miss: memory read, then CompData UC");
    expect_entry("ReadClean UDP miss", set, a, SF_UNIQUE, bit_of(REQ), REQ);

    // ReadClean with a sharer left: CompData SC
    set = 493;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    place(set, 2, entry_of(SF_OWNED, bit_of(OWN) | bit_of(SH1), OWN, a));
    p = req_of(23, REQ_READ_CLEAN, a, REQ, 1);
    run(2, p, first);
    partial_step(p, first, snp, o);
    partial_step(p, o, snp, done);
    expect_true(done.then_compdata && done.resp == RESP_SC, "ReadClean UDP with a sharer: SC");
    expect_entry("ReadClean UDP with a sharer", set, a, SF_SHARED, bit_of(SH1) | bit_of(REQ), 0);

    // ReadShared, SLC miss: memory completes the line, and the requester takes it dirty
    set = 494;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(24, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, first);
    partial_step(p, first, snp, o);
    expect_true(mem_q.size() == 1 && !mem_q[0].write && o.then_result,
                "ReadShared UDP miss: memory read into the line");
    partial_step(p, o, snp, done);
    expect_true(done.then_compdata && done.resp == RESP_UD_PD && mem_q.size() == 0,
                "ReadShared UDP miss: CompData UD_PD from the completed line");
    expect_entry("ReadShared UDP miss", set, a, SF_UNIQUE, bit_of(REQ), REQ);

    // ReadUnique, SLC hit: merged into the SLC, then UD_PD from the SLC line
    set = 495;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    slc_mem[slc_set_of(a)][6] = slc_line(a, 1'b1, '0);
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(25, REQ_READ_UNIQUE, a, REQ, 1);
    run(2, p, first);
    partial_step(p, first, snp, o);
    expect_cmd(0, SLC_DCMD_WRITE, 6, a, 1'b1, first.line, "ReadUnique UDP hit merge");
    partial_step(p, o, snp, done);
    expect_cmd(0, SLC_DCMD_READ, 6, a, 1'b1, first.line, "ReadUnique UDP hit read back");
    expect_true(done.then_compdata && done.resp == RESP_UD_PD, "ReadUnique UDP hit: UD_PD");

    // CleanInvalid, SLC miss: memory completes the line, which is then written whole
    set = 496;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(26, REQ_CLEAN_INVALID, a, 2, 0);
    run(2, p, first);
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_CLEAN_INVALID,
                "CleanInvalid UDP: SnpCleanInvalid");
    partial_step(p, first, snp, o);
    expect_true(mem_q.size() == 1 && !mem_q[0].write && o.then_result && !o.then_comp,
                "CleanInvalid UDP miss: memory read first");
    partial_step(p, o, snp, done);
    expect_true(mem_q.size() == 1 && mem_q[0].write && mem_q[0].full && done.then_comp,
                "CleanInvalid UDP miss: whole line written, then Comp");

    // CleanShared, SLC hit: merged into the SLC, then the dirty SLC line goes to memory
    set = 497;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    slc_mem[slc_set_of(a)][1] = slc_line(a, 1'b0, '0);
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(27, REQ_CLEAN_SHARED, a, 2, 0);
    run(2, p, first);
    partial_step(p, first, snp, o);
    expect_cmd(0, SLC_DCMD_WRITE, 1, a, 1'b1, first.line, "CleanShared UDP hit merge");
    partial_step(p, o, snp, done);
    expect_true(
        done.then_comp && mem_q.size() == 1 && mem_q[0].write && mem_q[0].full &&
                mem_q[0].data_pending,
        "CleanShared UDP hit: the merged SLC line written to memory");
    expect_cmd(0, SLC_DCMD_VICTIM, 1, a, 1'b0, mem_q.size() != 0 ? mem_q[0].line : '0,
               "CleanShared UDP hit write-back");

    // WriteUniquePtl: the snoop bytes are used as they are, in one partial write
    set = 498;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(28, REQ_WRITE_UNIQUE_PTL, a, 2, 0);
    run(2, p, first);
    run_result(p, first, 1'b1, snp, 1'b1, RESP_UD_PD, done);
    expect_true(mem_q.size() == 1 && mem_q[0].write && !mem_q[0].full && !done.then_result,
                "WriteUniquePtl UDP: one partial write, no completion read");

    // ReadShared with DCT: the owner in UDP answers SnpSharedFwd with partial data and does not
    // forward, so the slice completes the line and sends CompData itself
    cfg.dct_en = 1'b1;
    set = 507;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(31, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, first);
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_SHARED_FWD && first.direct,
                "ReadShared DCT UDP: SnpSharedFwd to the owner");
    partial_step(p, first, snp, o);
    expect_true(mem_q.size() == 1 && !mem_q[0].write && o.then_result && !o.direct,
                "ReadShared DCT UDP: memory read into the line");
    partial_step(p, o, snp, done);
    expect_true(done.then_compdata && done.resp == RESP_UD_PD && !done.direct,
                "ReadShared DCT UDP: CompData UD_PD from the slice");
    expect_entry("ReadShared DCT UDP", set, a, SF_UNIQUE, bit_of(REQ), REQ);
    cfg.dct_en = 1'b0;

    // StashOnceShared, SLC miss: memory completes the line, which goes home before the offer
    cfg.rnf_base = node_id_t'(RNF_BASE);
    cfg.stash_en = '1;
    set = 505;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = stash_req(29, REQ_STASH_ONCE_SHARED, a, TGT);
    run(2, p, first);
    expect_true(first.comp_now && snp_q.size() == 1 && snp_q[0].opcode == SNP_SHARED,
                "StashOnceShared UDP: Comp at once, SnpShared to the owner");
    partial_step(p, first, snp, o);
    expect_true(mem_q.size() == 1 && !mem_q[0].write && o.then_result && snp_q.size() == 0,
                "StashOnceShared UDP miss: memory read before the offer");
    partial_step(p, o, snp, done);
    expect_stash_snoop(SNP_STASH_SHARED, done, "StashOnceShared UDP miss offer");
    expect_true(mem_q.size() == 1 && mem_q[0].write && mem_q[0].full,
                "StashOnceShared UDP miss: the completed line written home");

    // WriteUniquePtlStash: the union of the bytes is partial, so memory completes it
    set = 506;
    a = line_at(set, 3);
    slc_mem[slc_set_of(a)] = '0;
    place(set, 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = stash_req(30, REQ_WRITE_UNIQUE_PTL_STASH, a, TGT);
    run(2, p, first);
    run_result(p, first, 1'b1, snp, 1'b1, RESP_I, done);
    expect_stash_snoop(SNP_UNIQUE_STASH, done, "WriteUniquePtlStash UDP offer");
    expect_true(mem_q.size() == 1 && !mem_q[0].write,
                "WriteUniquePtlStash UDP: memory read completes the line");
    cfg.stash_en = '0;
    cfg.dmt_en   = 1'b0;
  endtask

  task automatic test_atomic();
    line_addr_t a;
    pass_req_t p;
    pass_out_t o;
    int set;
    int takes;
    $display("tb_tagpipe: atomic passes");
    refill_resources();

    // AtomicLoad with an owner: two lines, DBIDResp and SnpUnique with RetToSrc
    set = 430;
    a   = line_at(set, 7);
    place(set, 0, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    p = req_of(28, REQ_ATOMIC_LOAD, a, 2, 0);
    p.atomic_op = ATOMIC_UMAX;
    p.size = 3'd3;
    p.offset = 6'h28;
    takes = operand_takes;
    run(2, p, o);
    expect_true(
        take_q.size() == 2 && take_q[0].owner == owner_t'(p.trk) &&
                take_q[1].owner == owner_t'(p.trk) && operand_takes == takes + 1,
        "atomic: line and operand line taken for the entry");
    expect_true(
        o.has_line && o.has_operand && o.line != o.operand_line &&
                o.send_dbid && o.dbid_op == RSP_DBID_RESP && o.exp_wdata && o.then_result,
        "atomic: DBIDResp and one data beat awaited");
    expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_UNIQUE && snp_q[0].targets == bit_of(OWN
                ) && snp_q[0].ret_valid && mem_q.size() == 0,
                "atomic with owner: SnpUnique with RetToSrc, no memory read yet");

    // The owner returned nothing: read memory
    p = next_pass(p, o);
    p.snp_valid = 1'b1;
    p.snp = '0;
    p.wdata_valid = 1'b1;
    run(0, p, o);
    expect_true(
        mem_q.size() == 1 && !mem_q[0].write && !mem_q[0].direct && o.exp_mem &&
                o.then_result && alu_q.size() == 0,
        "atomic: memory read after SnpResp I");

    // Everything in: compute
    p = next_pass(p, o);
    run(0, p, o);
    expect_true(
        alu_q.size() == 1 && alu_q[0].trk == p.trk && alu_q[0].line == p.line &&
                alu_q[0].operand_line == p.operand_line && alu_q[0].op == ATOMIC_UMAX &&
                alu_q[0].size == 3'd3 && alu_q[0].offset == 6'h28 &&
                alu_q[0].opcode == REQ_ATOMIC_LOAD && o.exp_alu && o.then_result &&
                mem_q.size() == 0,
        "atomic: compute sent with both lines");

    // Computed: write memory, drop the SF entry, clear the monitor, CompData I
    p = next_pass(p, o);
    p.alu_done = 1'b1;
    run(0, p, o);
    expect_true(
        mem_q.size() == 1 && mem_q[0].write && mem_q[0].full && mem_q[0].line == p.line &&
                o.then_compdata && o.resp == RESP_I && o.resp_err == RESP_ERR_OK &&
                o.has_operand && o.operand_line == p.operand_line,
        "atomic result: full write and CompData I");
    expect_true(mon_q.size() == 1 && mon_q[0].op == MONITOR_CLEAR,
                "atomic result: monitor cleared");
    expect_entry("atomic result", set, a, SF_INVALID, '0, 0);

    // DERR and malformed
    p.alu_derr = 1'b1;
    run(0, p, o);
    expect_true(o.then_compdata && o.resp_err == RESP_ERR_DERR, "atomic result: DERR");
    p.alu_derr = 1'b0;
    p.alu_malformed = 1'b1;
    run(0, p, o);
    expect_true(o.then_compdata && o.resp_err == RESP_ERR_NDERR, "atomic result: NDERR");

    // AtomicStore with no holder: memory read at once, compute at the first result pass
    set = 431;
    a   = line_at(set, 7);
    place(set, 0, '0);
    p = req_of(29, REQ_ATOMIC_STORE, a, REQ, 1);
    run(2, p, o);
    expect_true(
        mem_q.size() == 1 && !mem_q[0].write && o.exp_mem && o.exp_wdata &&
                snp_q.size() == 0 && o.then_result,
        "AtomicStore miss: memory read at once");
    p = next_pass(p, o);
    p.wdata_valid = 1'b1;
    run(0, p, o);
    expect_true(alu_q.size() == 1 && o.exp_alu, "AtomicStore: compute at the first result pass");
    p = next_pass(p, o);
    p.alu_done = 1'b1;
    run(0, p, o);
    expect_true(o.then_comp && o.resp == RESP_I && mem_q.size() == 1 && mem_q[0].write,
                "AtomicStore result: Comp I and the line written");

    // The data buffer's compute port is busy: the pass replays
    p = next_pass(p, o);
    p.ctx.phase = CTX_WDATA;
    p.ctx.mem_rd = 1'b1;
    alu_cmd_ready = 1'b0;
    run(0, p, o);
    expect_true(alu_q.size() == 0, "atomic compute held while the port is busy");
    p.trk = trk_id_t'(30);
    run(0, p, o);
    expect_true(o.replay && o.lack == '0, "second compute replays while one waits");
    alu_cmd_ready = 1'b1;
    @(negedge clk);
    expect_true(alu_q.size() == 1 && alu_q[0].trk == trk_id_t'(29), "held compute sent");
  endtask

  // Directed hazard tests

  // Same set: the second pass waits until the first has left S6
  task automatic test_same_set();
    line_addr_t a;
    line_addr_t b;
    int t0;
    int t1;
    $display("tb_tagpipe: same-set hold");
    refill_resources();
    a = line_at(100, 1);
    b = line_at(100, 2);
    place(100, 0, '0);
    clear_logs();
    @(negedge clk);
    pres_valid = 1'b1;
    pres = mk_pass(PASS_RESULT, 1, REQ_READ_ONCE, a, 0, 0);
    pres.ctx.phase = CTX_SNOOP;
    pres.has_line = 1'b1;
    pres.snp_valid = 1'b1;
    preq_valid = 1'b1;
    preq = mk_pass(PASS_REQUEST, 2, REQ_READ_ONCE, b, 0, 0);
    @(negedge clk);
    pres_valid = 1'b0;
    while (accept_q.size() < 2) @(negedge clk);
    preq_valid = 1'b0;
    t0 = accept_q[0].cycle;
    t1 = accept_q[1].cycle;
    expect_true(accept_q[0].port == 0 && accept_q[1].port == 2, "result pass first");
    expect_true(t1 - t0 == 6, $sformatf("same-set pass taken %0d cycles later, expected 6", t1 - t0
                ));
    repeat (10) @(negedge clk);

    // Another set in another bank follows at once
    clear_logs();
    @(negedge clk);
    pres_valid = 1'b1;
    pres = mk_pass(PASS_RESULT, 1, REQ_READ_ONCE, a, 0, 0);
    pres.ctx.phase = CTX_SNOOP;
    pres.has_line = 1'b1;
    preq_valid = 1'b1;
    preq = mk_pass(PASS_REQUEST, 2, REQ_READ_ONCE, line_at(101, 2), 0, 0);
    @(negedge clk);
    pres_valid = 1'b0;
    while (accept_q.size() < 2) @(negedge clk);
    preq_valid = 1'b0;
    expect_true(accept_q[1].cycle - accept_q[0].cycle == 1, "other set taken next cycle");

    // Sets that share only the SLC index are held too
    repeat (10) @(negedge clk);
    clear_logs();
    @(negedge clk);
    pres_valid = 1'b1;
    pres = mk_pass(PASS_RESULT, 1, REQ_READ_ONCE, a, 0, 0);
    pres.ctx.phase = CTX_SNOOP;
    pres.has_line = 1'b1;
    preq_valid = 1'b1;
    preq = mk_pass(PASS_REQUEST, 2, REQ_READ_ONCE, line_at(100 + SLC_SETS, 2), 0, 0);
    @(negedge clk);
    pres_valid = 1'b0;
    while (accept_q.size() < 2) @(negedge clk);
    preq_valid = 1'b0;
    expect_true(accept_q[1].cycle - accept_q[0].cycle == 6, "same SLC set held");
    repeat (10) @(negedge clk);
  endtask

  // Bank port: a pass reaching S1 while S6 writes its bank waits one cycle
  task automatic test_bank_port();
    int t0;
    int offered;
    $display("tb_tagpipe: bank-port stall");
    for (int other_bank = 0; other_bank < 2; other_bank++) begin
      refill_resources();
      place(200, 0, '0);
      clear_logs();
      // A ReadShared miss allocates, so its S6 writes the row of set 200 (bank 0)
      @(negedge clk);
      preq_valid = 1'b1;
      preq = mk_pass(PASS_REQUEST, 4, REQ_READ_SHARED, line_at(200, 5), REQ, 1);
      @(negedge clk);
      preq_valid = 1'b0;
      t0 = accept_q[0].cycle;
      // Offer the next pass so that it reaches S1 in the write cycle
      while (cycle < t0 + 5) @(negedge clk);
      offered = cycle;
      preq_valid = 1'b1;
      preq =
          mk_pass(PASS_REQUEST, 5, REQ_READ_ONCE, line_at((other_bank != 0) ? 201 : 204, 6), 0, 0);
      while (accept_q.size() < 2) @(negedge clk);
      preq_valid = 1'b0;
      expect_true(sfw_cycle_q.size() == 1 && sfw_cycle_q[0] == offered,
                  "row written in the offer cycle");
      expect_true(accept_q[1].cycle - offered == ((other_bank != 0) ? 0 : 1), $sformatf(
                  "bank %s: taken %0d cycles after offer",
                  (other_bank != 0) ? "other" : "same",
                  accept_q[1].cycle - offered
                  ));
      repeat (10) @(negedge clk);
    end
  endtask

  // Way locks steer the victim, and a fully locked set replays
  task automatic test_way_locks();
    pass_out_t result;
    logic [PLRU_W-1:0] tree;
    int expected;
    way_mask_t locks;
    $display("tb_tagpipe: way locks and SF victims");
    for (int trial = 0; trial < 6; trial++) begin
      refill_resources();
      for (int w = 0; w < WAYS; w++) begin
        sf_mem[300][w] = entry_of(SF_SHARED, bit_of(w + 1), 0, line_at(300, 1000 + w));
      end
      tree = PLRU_W'($urandom);
      seed_plru(300, tree);
      locks = (trial == 5) ? '1 : way_mask_t'($urandom) | way_mask_t'(1 << trial);
      if (trial < 5) locks[$urandom_range(WAYS-1)] = 1'b0;
      lock_tab[300] = locks;
      expected = ref_victim(tree, ~locks);
      run(2, mk_pass(PASS_REQUEST, 9, REQ_READ_SHARED, line_at(300, 77), REQ, 1), result);
      if (trial == 5) begin
        expect_true(result.replay && result.lack == '0, "fully locked set replays");
        expect_true(
            snp_q.size() == 0 && mem_q.size() == 0 && take_q.size() == 0 && vba_q.size() == 0,
            "replay takes nothing");
      end else begin
        expect_true(!result.replay && result.sf_lock && result.sf_way == way_t'(expected),
                    $sformatf("victim way %0d, expected %0d", result.sf_way, expected));
        expect_true(!locks[result.sf_way], "victim is unlocked");
        expect_true(sfp_mem[300][PLRU_W-1:0] == ref_touch(tree, expected),
                    "pLRU points away from the new line");
        expect_true(ref_victim(sfp_mem[300][PLRU_W-1:0], '1) != expected,
                    "new line is not the next victim");
        expect_true(vba_q.size() == 1 && vba_q[0].addr == line_at(300, 1000 + expected
                    ) && vba_q[0].presence == bit_of(expected + 1), "victim moved to the buffer");
        expect_true(
            take_q.size() == 2 && take_q[0].owner == owner_t'(9) &&
                    take_q[1].owner == owner_t'(TRK_ENTRIES) + owner_t'(vb_alloc_idx_seen),
            "lines taken for the entry and the victim");
        expect_true(vba_q.size() == 1 && take_q.size() == 2 && vba_q[0].line == take_q[1].line,
                    "victim carries its own line");
      end
      lock_tab[300] = '0;
      for (int v = 0; v < VB_ENTRIES; v++) vb_live[v] = 1'b0;
    end
  endtask

  // Victim-buffer compare: a matching pass is cancelled; a victim pass skips its own entry
  task automatic test_vb_compare();
    pass_out_t  result;
    line_addr_t a;
    $display("tb_tagpipe: victim-buffer compare");
    refill_resources();
    a = line_at(400 - SF_SETS / 2, 9);
    place(int'(a[SF_SET_W-1:0]), 3, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    vb_live[5] = 1'b1;
    vb_line_addr[5] = a;
    run(2, mk_pass(PASS_REQUEST, 11, REQ_READ_SHARED, a, REQ, 1), result);
    expect_true(result.vb_wait && result.vb_idx == vb_id_t'(5), "pass waits for victim entry 5");
    expect_true(
        snp_q.size() == 0 && mem_q.size() == 0 && take_q.size() == 0 && sfw_set_q.size() == 0,
        "cancelled pass does nothing");

    // The victim pass of entry 5 itself
    clear_logs();
    @(negedge clk);
    vpass_valid = 1'b1;
    vpass = '{
        vb: 5,
        addr: a,
        got_data: 1'b1,
        data_pd: 1'b1,
        line: 6'd42,
        owner: '0,
        data_ptl: 1'b0
    };
    @(negedge clk);
    while (accept_q.size() == 0) @(negedge clk);
    vpass_valid = 1'b0;
    repeat (8) @(negedge clk);
    expect_true(vbd_q.size() == 1 && vbd_q[0] == vb_id_t'(5), "victim pass done");
    expect_true(out_q.size() == 0, "victim pass gives no tracker outcome");
    expect_true(
        mem_q.size() == 1 && mem_q[0].write && mem_q[0].full && mem_q[0].addr == a &&
                mem_q[0].line == 6'd42,
        "victim data written to memory");
    vb_live[5] = 1'b0;
  endtask

  // Resources: a short pass replays with its lack bits; reservations bind requests only
  task automatic test_replay();
    pass_out_t  result;
    line_addr_t a;
    $display("tb_tagpipe: replay and reservations");
    a = line_at(410 - SF_SETS / 2, 3);
    refill_resources();
    place(int'(a[SF_SET_W-1:0]), 0, '0);
    db_limit = 0;
    rd_slots = 0;
    run(2, mk_pass(PASS_REQUEST, 12, REQ_READ_ONCE, a, 0, 0), result);
    expect_true(result.replay && result.lack == 4'b0110, $sformatf(
                "lack %b, expected 0110", result.lack));
    expect_true(take_q.size() == 0 && mem_q.size() == 0, "replay takes nothing");
    expect_true(result.ctx == flow_ctx_t'(0), "replay keeps its context");

    refill_resources();
    resv[LACK_DB] = 1'b1;
    run(2, mk_pass(PASS_REQUEST, 12, REQ_READ_ONCE, a, 0, 0), result);
    expect_true(result.replay && result.lack == 4'b0010, "request yields a reserved line");
    run(2, mk_pass(PASS_REPLAY, 12, REQ_READ_ONCE, a, 0, 0), result);
    expect_true(!result.replay && take_q.size() == 1 && mem_q.size() == 1,
                "replay uses the reserved line");

    // Victim buffer full: an SF allocation that must evict waits for a victim entry
    refill_resources();
    for (int w = 0; w < WAYS; w++) begin
      sf_mem[int'(a[SF_SET_W-1:0])][w] =
          entry_of(SF_SHARED, bit_of(w), 0, line_at(int'(a[SF_SET_W-1:0]), 500 + w));
    end
    for (int v = 0; v < VB_ENTRIES; v++) begin
      vb_live[v] = 1'b1;
      vb_line_addr[v] = line_at(5, 600 + v);
    end
    run(2, mk_pass(PASS_REQUEST, 12, REQ_READ_SHARED, a, REQ, 1), result);
    expect_true(result.replay && result.lack == 4'b0001, $sformatf(
                "full victim buffer: lack %b, expected 0001", result.lack));
    expect_true(vba_q.size() == 0 && take_q.size() == 0 && mem_q.size() == 0,
                "full victim buffer: nothing taken");
    for (int v = 0; v < VB_ENTRIES; v++) vb_live[v] = 1'b0;
    place(int'(a[SF_SET_W-1:0]), 0, '0);

    // Memory write slot for a result pass
    refill_resources();
    wr_slots = 0;
    place(int'(a[SF_SET_W-1:0]), 0, entry_of(SF_UNIQUE, bit_of(REQ), REQ, a));
    begin
      pass_req_t p;
      p = mk_pass(PASS_RESULT, 13, REQ_WRITE_BACK_FULL, a, REQ, 1);
      p.ctx.phase = CTX_WDATA;
      p.ctx.listed = 1'b1;
      p.has_line = 1'b1;
      p.line = 6'd7;
      p.wdata_valid = 1'b1;
      p.wdata.resp = RESP_UD_PD;
      run(0, p, result);
      expect_true(result.replay && result.lack == 4'b1000 && result.has_line && result.line == 6'd7,
                  "result pass waits for a write slot and keeps its line");
    end
  endtask

  // Victim entries whose two TxnIDs are both held by records are not used, also by a pass
  // that reaches S4 while the pass ahead of it takes the one open entry
  task automatic fill_set(input int set, input int tag_base);
    for (int w = 0; w < WAYS; w++) begin
      sf_mem[set][w] = entry_of(SF_SHARED, bit_of(w), 0, line_at(set, tag_base + w));
    end
  endtask

  task automatic test_vb_held();
    pass_out_t result;
    line_addr_t a;
    line_addr_t b;
    pass_req_t pa;
    pass_req_t pb;
    int waited;
    $display("tb_tagpipe: victim entries with held TxnIDs");
    a = line_at(430, 3);
    b = line_at(431, 3);

    // Every entry free, every TxnID held
    refill_resources();
    fill_set(430, 700);
    vb_absorbed = '1;
    run(2, mk_pass(PASS_REQUEST, 14, REQ_READ_SHARED, a, REQ, 1), result);
    expect_true(result.replay && result.lack == 4'b0001, $sformatf(
                "held victim entries: lack %b, expected 0001", result.lack));
    expect_true(vba_q.size() == 0 && take_q.size() == 0 && mem_q.size() == 0,
                "held victim entries: nothing taken");

    // One TxnID of each entry held: the entries stay usable
    vb_absorbed = {VB_ENTRIES'(0), {VB_ENTRIES{1'b1}}};
    run(2, mk_pass(PASS_REPLAY, 14, REQ_READ_SHARED, a, REQ, 1), result);
    expect_true(!result.replay && vba_q.size() == 1, "one TxnID held: victim taken");
    repeat (5) @(negedge clk);
    for (int v = 0; v < VB_ENTRIES; v++) vb_live[v] = 1'b0;

    // One open entry and two passes in a row that need it
    refill_resources();
    fill_set(430, 800);
    fill_set(431, 800);
    vb_absorbed = '1;
    vb_absorbed[5] = 1'b0;
    clear_logs();
    pa = mk_pass(PASS_REPLAY, 15, REQ_READ_SHARED, a, REQ, 1);
    pb = mk_pass(PASS_REQUEST, 16, REQ_READ_SHARED, b, SH1, 1);
    @(negedge clk);
    pres_valid = 1'b1;
    pres = pa;
    preq_valid = 1'b1;
    preq = pb;
    @(negedge clk);
    pres_valid = 1'b0;
    waited = 0;
    while (accept_q.size() < 2 && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    preq_valid = 1'b0;
    expect_true(accept_q.size() == 2 && accept_q[1].cycle - accept_q[0].cycle == 1,
                "two victim passes a cycle apart");
    waited = 0;
    while (out_q.size() < 2 && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    expect_true(out_q.size() == 2, "two outcomes");
    expect_true(vba_q.size() == 1, $sformatf("one open entry: %0d victims taken", vba_q.size()));
    if (out_q.size() == 2) begin
      expect_true(!out_q[0].replay && out_q[1].replay && out_q[1].lack == 4'b0001, $sformatf(
                  "second pass lacks the victim buffer: replay %b lack %b", out_q[1].replay,
                  out_q[1].lack));
    end
    repeat (5) @(negedge clk);
    for (int v = 0; v < VB_ENTRIES; v++) vb_live[v] = 1'b0;
    vb_absorbed = '0;
    place(430, 0, '0);
    place(431, 0, '0);
  endtask

  // Saturated write slots: the first freed slot goes to a waiting victim pass, not to a
  // replay that reaches S4 while the victim pass waits or is on its way
  task automatic test_victim_write_slot();
    line_addr_t victim_line;
    line_addr_t replay_line;
    pass_req_t p;
    int replay_taken;
    int victim_taken;
    int waited;
    $display("tb_tagpipe: victim pass and saturated write slots");
    refill_resources();
    clear_logs();
    wr_slots = 0;
    victim_line = line_at(450 - SF_SETS / 2, 7);
    replay_line = line_at(451 - SF_SETS / 2, 7);
    place(451 - SF_SETS / 2, 0, '0);
    for (int i = 0; i < 3; i++) place(460 - SF_SETS / 2 + i, 0, '0);
    vb_live[3] = 1'b1;
    vb_line_addr[3] = victim_line;
    @(negedge clk);
    vpass_valid = 1'b1;
    vpass = '{
        vb: 3,
        addr: victim_line,
        got_data: 1'b1,
        data_pd: 1'b1,
        line: 6'd21,
        owner: '0,
        data_ptl: 1'b0
    };

    // Reads keep S2 to S4 busy, then a write that already waited for a slot comes back
    for (int i = 0; i < 3; i++) begin
      offer(2, mk_pass(PASS_REQUEST, 51 + i, REQ_READ_ONCE, line_at(460 - SF_SETS / 2 + i, 7), 0, 0
            ));
    end
    p = mk_pass(PASS_REPLAY, 50, REQ_WRITE_UNIQUE_FULL, replay_line, 0, 0);
    p.ctx.phase = CTX_WDATA;
    p.has_line = 1'b1;
    p.line = 6'd20;
    p.wdata_valid = 1'b1;
    p.lacked = 4'b1000;
    offer(2, p);
    replay_taken = accept_q[accept_q.size()-1].cycle;
    expect_true(vpass_valid && accept_q.size() == 4, "victim pass waits while no slot is free");

    // One slot frees while the replay is in S2
    wr_slots = 1;
    victim_taken = -1;
    waited = 0;
    while (waited < TIMEOUT && (victim_taken < 0 || out_q.size() < 4)) begin
      @(negedge clk);
      waited++;
      foreach (accept_q[i]) begin
        if (accept_q[i].port == 1 && victim_taken < 0) begin
          victim_taken = accept_q[i].cycle;
          vpass_valid  = 1'b0;
        end
      end
    end
    repeat (8) @(negedge clk);
    expect_true(victim_taken >= 0, "victim pass taken once a slot frees");
    expect_true(victim_taken < 0 || victim_taken - replay_taken <= 2, $sformatf(
                "victim pass taken %0d cycles after the replay, expected while it is in S2 or S3",
                victim_taken - replay_taken
                ));
    expect_true(
        mem_q.size() == 4 && mem_q[3].write && mem_q[3].full && mem_q[3].addr == victim_line &&
                mem_q[3].line == 6'd21,
        "the freed slot carries the victim's write");
    expect_true(
        out_q.size() == 4 && out_q[3].trk == trk_id_t'(50) && out_q[3].replay &&
                    out_q[3].lack == 4'b0001 && !out_q[3].line_handed,
        "replay waits again, for the victim entry whose pass holds the write slot");
    expect_true(vbd_q.size() == 1 && vbd_q[0] == vb_id_t'(3), "victim pass done");
    vb_live[3] = 1'b0;
  endtask

  // A scrub step in S2 or S3 claims no write slot, because maintenance never writes memory
  task automatic test_maint_no_claim();
    pass_out_t result;
    line_addr_t a;
    line_addr_t scrubbed;
    int set;
    $display("tb_tagpipe: scrub step behind a request that writes memory");
    refill_resources();
    a   = line_at(368, 58);
    set = slc_set_of(a);
    place(368, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][5] = slc_line(a, 1'b1, '0);
    scrubbed = line_at(372, 59);
    slc_mem[slc_set_of(scrubbed)] = '0;
    slc_mem[slc_set_of(scrubbed)][3] = slc_line(scrubbed, 1'b0, '0);
    clear_logs();

    // Start the scrub step in the cycle after the request, so it is in S3 at the request's S4
    offer(2, mk_pass(PASS_REQUEST, 44, REQ_CLEAN_INVALID, a, 20, 0));
    maint_valid = 1'b1;
    maint = '0;
    maint.kind = MAINT_SCRUB;
    maint.set = SLC_SET_W_MAX'(slc_set_of(scrubbed));
    maint.way = 4'd3;
    do @(posedge clk); while (!maint_ready);
    @(negedge clk);
    maint_valid = 1'b0;
    wait_out(result);
    expect_true(!result.replay && result.lack == '0, $sformatf(
                "CleanInvalid dirty beside a scrub step: no replay (replay %0d, lack %b)",
                result.replay,
                result.lack
                ));
    expect_true(mem_q.size() == 1 && mem_q[0].write && mem_q[0].addr == a,
                "CleanInvalid dirty beside a scrub step: memory write of the SLC copy");
    repeat (8) @(negedge clk);
  endtask

  // Arbitration: result, then victim, then request
  task automatic test_arbitration();
    $display("tb_tagpipe: arbitration order");
    refill_resources();
    clear_logs();
    place(420 - SF_SETS / 2, 0, '0);
    place(421 - SF_SETS / 2, 0, '0);
    @(negedge clk);
    pres_valid = 1'b1;
    pres = mk_pass(PASS_RESULT, 20, REQ_READ_ONCE, line_at(420 - SF_SETS / 2, 1), 0, 0);
    pres.ctx.phase = CTX_SNOOP;
    pres.has_line = 1'b1;
    preq_valid = 1'b1;
    preq = mk_pass(PASS_REPLAY, 21, REQ_READ_ONCE, line_at(421 - SF_SETS / 2, 1), 0, 0);
    vpass_valid = 1'b1;
    vpass = '{
        vb: 2,
        addr: line_at(422 - SF_SETS / 2, 1),
        got_data: 1'b1,
        data_pd: 1'b1,
        line: 3,
        owner: '0,
        data_ptl: 1'b0
    };
    vb_live[2] = 1'b1;
    vb_line_addr[2] = vpass.addr;
    @(negedge clk);
    pres_valid = 1'b0;
    @(negedge clk);
    vpass_valid = 1'b0;
    @(negedge clk);
    preq_valid = 1'b0;
    expect_true(
        accept_q.size() == 3 && accept_q[0].port == 0 && accept_q[1].port == 1 &&
                accept_q[2].port == 2,
        "result, victim, replay in that order");
    repeat (10) @(negedge clk);
    vb_live[2] = 1'b0;
  endtask

  // Array errors: SF double-bit way, pLRU single and double
  task automatic test_errors();
    pass_out_t result;
    line_addr_t a;
    int errs;
    $display("tb_tagpipe: array errors");
    refill_resources();
    a = line_at(430 - SF_SETS / 2, 4);
    place(int'(a[SF_SET_W-1:0]), 2, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    inj_double[a[SF_SET_W-1:0]] = way_mask_t'(1 << 2);
    degrade_count = 0;
    begin
      pass_req_t p;
      sf_entry_t got;
      p = mk_pass(PASS_REQUEST, 30, REQ_READ_UNIQUE, a, REQ, 1);
      run(2, p, result);

      // The owner is unknown once its way is lost: snoop everyone else, read nothing yet
      expect_true(snp_q.size() == 1 && snp_q[0].opcode == SNP_UNIQUE && snp_q[0].targets == ~bit_of(
                  REQ) && snp_q[0].ret_valid && snp_q[0].ret_all,
                  "lost way: SnpUnique to every other RN-F, all asked for data");
      expect_true(mem_q.size() == 0 && result.then_result && result.exp_snoop && !result.exp_mem,
                  "lost way: no memory read alongside the snoop");
      expect_true(degrade_count == 1, "set marked degraded");
      expect_true(sfw_set_q.size() == 1 && sfw_row_q[0][2].state == SF_INVALID,
                  "row rewritten without the lost way");

      // The old owner answers with dirty data, which the requester gets as UD_PD
      p.kind = PASS_RESULT;
      p.ctx = result.ctx;
      p.has_line = result.has_line;
      p.line = result.line;
      p.snp_valid = 1'b1;
      p.snp = snp_res('0, 1, 1, RESP_I_PD, OWN);
      run(0, p, result);
      expect_true(mem_q.size() == 0 && result.then_compdata && result.resp == RESP_UD_PD,
                  "lost way: CompData UD_PD from the owner's data, no memory read");
      got = '0;
      if (sfw_row_q.size() == 1) begin
        for (int w = 0; w < WAYS; w++) begin
          if (sfw_row_q[0][w].state != SF_INVALID) got = sfw_row_q[0][w];
        end
      end
      expect_true(got.state == SF_UNIQUE && got.presence == bit_of(REQ
                  ) && got.owner == rnf_idx_t'(REQ), "lost way: entry rebuilt with the requester");
    end
    degraded_set[a[SF_SET_W-1:0]] = 1'b0;

    // pLRU single-bit error on a miss, which leaves the tree alone
    a = line_at(431 - SF_SETS / 2, 4);
    place(int'(a[SF_SET_W-1:0]), 0, '0);
    seed_plru(int'(a[SF_SET_W-1:0]), 15'h1234);
    sfp_flip[a[SF_SET_W-1:0]] = PLRU_ROW_W'(1 << 3);
    ce_plru = 0;
    errs = 0;
    run(2, mk_pass(PASS_REQUEST, 31, REQ_READ_ONCE, a, 0, 0), result);
    expect_true(ce_plru == 1 && err_q.size() == 0, "pLRU single counted, not reported");
    expect_true(sfp_mem[a[SF_SET_W-1:0]][PLRU_W-1:0] == 15'h1234, "pLRU corrected in place");

    // pLRU double-bit error: reset and reported
    seed_plru(int'(a[SF_SET_W-1:0]), 15'h1234);
    sfp_flip[a[SF_SET_W-1:0]] = PLRU_ROW_W'(3 << 4);
    run(2, mk_pass(PASS_REQUEST, 31, REQ_READ_ONCE, a, 0, 0), result);
    expect_true(err_q.size() == 1 && err_q[0].sev == ERR_SEV_UNCORR, "pLRU double reported");
    expect_true(sfp_mem[a[SF_SET_W-1:0]] == '0, "pLRU entry reset");

    // A maintenance pass reads the pLRU entries too, so it counts and writes back
    seed_plru(int'(a[SF_SET_W-1:0]), 15'h0f0f);
    sfp_flip[a[SF_SET_W-1:0]] = PLRU_ROW_W'(1 << 6);
    ce_plru = 0;
    clear_logs();
    @(negedge clk);
    maint_valid = 1'b1;
    maint = '0;
    maint.kind = MAINT_POISON;
    maint.set = SLC_SET_W_MAX'(a[SLC_SET_W-1:0]);
    maint.addr = a;
    do @(posedge clk); while (!maint_ready);
    @(negedge clk);
    maint_valid = 1'b0;
    repeat (8) @(negedge clk);
    expect_true(ce_plru == 1 && err_q.size() == 0, "pLRU single in a maintenance pass counted");
    expect_true(sfp_mem[a[SF_SET_W-1:0]] == {seed_check, 15'h0f0f},
                "pLRU single in a maintenance pass written back");
  endtask

  // Snoop queue: commands survive a busy snoop engine in order
  task automatic test_snoop_queue();
    pass_out_t result;
    int sent;
    $display("tb_tagpipe: snoop engine backpressure");
    refill_resources();
    clear_logs();
    for (int i = 0; i < 12; i++) begin
      place(440 - SF_SETS / 2 + i, 1, entry_of(
            SF_UNIQUE, bit_of(OWN), OWN, line_at(440 - SF_SETS / 2 + i, 50)));
    end
    snp_ready = 1'b0;
    sent = 0;
    fork
      begin
        for (int i = 0; i < 12; i++) begin
          offer(2, mk_pass(
                PASS_REQUEST, 40 + i, REQ_READ_ONCE, line_at(440 - SF_SETS / 2 + i, 50), 0, 0));
        end
      end
      begin
        repeat (30) @(negedge clk);
        snp_ready = 1'b1;
      end
    join
    repeat (20) @(negedge clk);
    expect_true(snp_q.size() == 12, $sformatf("%0d snoops out of 12", snp_q.size()));
    foreach (snp_q[i]) begin
      expect_true(snp_q[i].owner == owner_t'(40 + i), "snoops leave in pass order");
    end
  endtask

  // System-level cache

  function automatic int slc_set_of(input line_addr_t addr);
    return int'(addr) % SLC_SETS;
  endfunction

  function automatic slc_tag_entry_t slc_line(input line_addr_t addr, input bit dirty,
                                              input logic [GRANS_PER_LINE-1:0] poison);
    slc_tag_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.dirty = dirty;
    entry.poison = poison;
    entry.tag = SLC_TAG_W'(addr >> SLC_SET_W);
    return entry;
  endfunction

  // A line in another SF set that shares the SLC set of addr
  function automatic line_addr_t slc_other(input line_addr_t addr, input int k);
    return line_addr_t'(longint'(addr) + longint'(k) * longint'(SF_SETS));
  endfunction

  task automatic seed_slc_plru(input int set, input logic [PLRU_W-1:0] tree);
    seed_tree = tree;
    #1;
    slcp_mem[set] = {seed_check, tree};
  endtask

  task automatic slc_group(input alloc_policy_e policy, input way_mask_t mask);
    cfg.policy[0]   = policy;
    cfg.way_mask[0] = mask;
  endtask

  // Run the request pass, then a result pass built from its outcome
  task automatic run_result(input pass_req_t first, input pass_out_t prev, input bit snp_valid,
                            input snp_result_t snp, input bit wdata_valid, input resp_t wresp,
                            output pass_out_t result);
    pass_req_t p;
    p = first;
    p.kind = PASS_RESULT;
    p.ctx = prev.ctx;
    p.has_line = prev.has_line;
    p.line = prev.line;
    p.snp_valid = snp_valid;
    p.snp = snp;
    p.wdata_valid = wdata_valid;
    p.wdata.resp = wresp;
    p.wdata.resp_err = RESP_ERR_OK;
    run(0, p, result);
  endtask

  function automatic void expect_cmd(input int idx, input slc_dcmd_op_e op, input int way,
                                     input line_addr_t addr, input bit trk_valid,
                                     input db_line_t line, input string what);
    expect_true(dcmd_q.size() > idx, {what, ": SLC command sent"});
    if (dcmd_q.size() > idx) begin
      expect_true(dcmd_q[idx].op == op, $sformatf(
                  "%s: command %s, expected %s", what, dcmd_q[idx].op.name(), op.name()));
      expect_true(
          dcmd_q[idx].way == way_t'(way) && dcmd_q[idx].addr == addr &&
                      int'(dcmd_q[idx].set) == slc_set_of(
          addr), $sformatf("%s: command way %0d addr %h", what, dcmd_q[idx].way, dcmd_q[idx].addr));
      expect_true(dcmd_q[idx].trk_valid == trk_valid, {what, ": command names the entry"});
      if (op != SLC_DCMD_SCRUB) begin
        expect_true(dcmd_q[idx].line == line, $sformatf(
                    "%s: command line %0d, expected %0d", what, dcmd_q[idx].line, line));
      end
    end
  endfunction

  // The SLC row after the pass: written with one way changed, or not written at all
  function automatic void expect_slc_row(input int set, input slc_tag_entry_t [WAYS-1:0] prior,
                                         input int way, input slc_tag_entry_t entry,
                                         input bit written, input string what);
    slc_tag_entry_t [WAYS-1:0] want;
    want = prior;
    if (way >= 0) want[way] = entry;
    if (written) begin
      expect_true(slcw_set_q.size() == 1 && slcw_set_q[0] == set, {what, ": SLC row written once"});
      if (slcw_row_q.size() == 1) begin
        expect_true(slcw_row_q[0] == want, {what, ": SLC row contents"});
      end
    end else begin
      expect_true(slcw_set_q.size() == 0, {what, ": SLC row not written"});
    end
  endfunction

  // Reads that hit take the SLC data and read no memory
  task automatic test_slc_hits();
    pass_out_t result;
    pass_out_t first;
    pass_req_t p;
    line_addr_t a;
    int set;
    slc_tag_entry_t [WAYS-1:0] prior;
    logic [PLRU_W-1:0] tree;
    $display("tb_tagpipe: SLC read hits");
    refill_resources();
    slc_group(ALLOC_ALL, '1);

    // Clean hit with no holder: READ at S5, four cycles after S1
    a   = line_at(300, 21);
    set = slc_set_of(a);
    place(300, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][5] = slc_line(a, 1'b0, '0);
    slc_mem[set][9] = slc_line(slc_other(a, 1), 1'b1, '0);
    prior = slc_mem[set];
    tree = 15'h2a5b;
    seed_slc_plru(set, tree);
    p = mk_pass(PASS_REQUEST, 12, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, result);
    expect_true(mem_q.size() == 0, "hit: no memory read");
    expect_true(dcmd_q.size() == 1, "hit: one SLC command");
    expect_cmd(0, SLC_DCMD_READ, 5, a, 1'b1, (take_q.size() != 0) ? take_q[0].line : '0, "hit");
    if (dcmd_q.size() == 1) expect_true(dcmd_q[0].trk == trk_id_t'(12), "hit: command entry");
    expect_true(dcmd_cycle_q.size() == 1 && dcmd_cycle_q[0] == accept_q[0].cycle + 4,
                "hit: READ leaves S5 four cycles after S1");
    expect_true(result.then_compdata && result.exp_slc && !result.exp_mem && result.resp == RESP_UC,
                "hit: CompData UC after the READ");
    expect_true(result.slc_lock && result.slc_way == way_t'(5), "hit: way locked");
    expect_true(result.has_line && !result.line_handed, "hit: entry keeps its line");
    expect_slc_row(set, prior, -1, '0, 1'b0, "hit");
    expect_true(slcp_mem[set][PLRU_W-1:0] == ref_touch(tree, 5), "hit: pLRU turned from way 5");

    // Dirty hit: the grant still carries no PassDirty and the line stays dirty
    a   = line_at(301, 22);
    set = slc_set_of(a);
    place(301, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][2] = slc_line(a, 1'b1, '0);
    prior = slc_mem[set];
    run(2, mk_pass(PASS_REQUEST, 13, REQ_READ_ONCE, a, REQ, 1), result);
    expect_true(mem_q.size() == 0 && result.then_compdata && result.resp == RESP_I,
                "dirty hit: CompData I from the SLC");
    expect_cmd(0, SLC_DCMD_READ, 2, a, 1'b1, (take_q.size() != 0) ? take_q[0].line : '0,
               "dirty hit");
    expect_slc_row(set, prior, -1, '0, 1'b0, "dirty hit");

    // ReadUnique with a sharer: no memory read beside the snoop, READ in the result pass
    a   = line_at(302, 23);
    set = slc_set_of(a);
    place(302, 4, entry_of(SF_SHARED, bit_of(SH1), 0, a));
    slc_mem[set] = '0;
    slc_mem[set][7] = slc_line(a, 1'b0, '0);
    p = mk_pass(PASS_REQUEST, 14, REQ_READ_UNIQUE, a, REQ, 1);
    run(2, p, first);
    expect_true(snp_q.size() == 1 && mem_q.size() == 0 && dcmd_q.size() == 0,
                "ReadUnique hit: snoop alone");
    expect_true(first.then_result && !first.ctx.mem_rd && !first.exp_mem,
                "ReadUnique hit: data source left to the result pass");
    run_result(p, first, 1'b1, snp_res('0, 1'b0, 1'b0, RESP_I, 0), 1'b0, RESP_I, result);
    expect_true(
        mem_q.size() == 0 && result.then_compdata && result.exp_slc && result.resp == RESP_UC,
        "ReadUnique hit: CompData UC from the SLC");
    expect_cmd(0, SLC_DCMD_READ, 7, a, 1'b1, first.line, "ReadUnique hit");

    // Owner snooped without data: the result pass serves the hit
    a   = line_at(303, 24);
    set = slc_set_of(a);
    place(303, 1, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    slc_mem[set] = '0;
    slc_mem[set][0] = slc_line(a, 1'b0, '0);
    p = mk_pass(PASS_REQUEST, 15, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, first);
    expect_true(snp_q.size() == 1 && dcmd_q.size() == 0 && mem_q.size() == 0,
                "owner listed: snoop first");
    run_result(p, first, 1'b1, snp_res('0, 1'b0, 1'b0, RESP_I, OWN), 1'b0, RESP_I, result);
    expect_true(mem_q.size() == 0 && result.then_compdata && result.resp == RESP_UC,
                "owner gave no data: CompData UC from the SLC");
    expect_cmd(0, SLC_DCMD_READ, 0, a, 1'b1, first.line, "owner gave no data");

    // Dirty data passed to the requester makes the SLC copy stale, so it is dropped
    a   = line_at(304, 25);
    set = slc_set_of(a);
    place(304, 1, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    slc_mem[set] = '0;
    slc_mem[set][3] = slc_line(a, 1'b1, '0);
    prior = slc_mem[set];
    p = mk_pass(PASS_REQUEST, 16, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, first);
    run_result(p, first, 1'b1, snp_res('0, 1'b1, 1'b1, RESP_I, OWN), 1'b0, RESP_I, result);
    expect_true(result.resp == RESP_UD_PD && dcmd_q.size() == 0, "I_PD: CompData UD_PD");
    expect_slc_row(set, prior, 3, '0, 1'b1, "I_PD");

    // A corrected bit is written back even when nothing else changes
    a   = line_at(305, 26);
    set = slc_set_of(a);
    place(305, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][4] = slc_line(a, 1'b0, '0);
    prior = slc_mem[set];
    slc_inj_single[set] = 16'h0010;
    run(2, mk_pass(PASS_REQUEST, 17, REQ_READ_ONCE, a, REQ, 1), result);
    expect_slc_row(set, prior, -1, '0, 1'b1, "corrected row");

    // Queue four commands in the pipe while the SLC is not ready. The fifth pass
    // finds no room, so it replays and takes nothing.
    slc_dcmd_ready = 1'b0;
    for (int k = 0; k < 4; k++) begin
      a   = line_at(306 + k, 27);
      set = slc_set_of(a);
      place(306 + k, 0, '0);
      slc_mem[set] = '0;
      slc_mem[set][1] = slc_line(a, 1'b0, '0);
      run(2, mk_pass(PASS_REQUEST, 18 + k, REQ_READ_ONCE, a, REQ, 1), result);
      expect_true(!result.replay && result.exp_slc && dcmd_q.size() == 0,
                  "SLC not ready: command queued");
    end
    a   = line_at(310, 27);
    set = slc_set_of(a);
    place(310, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][1] = slc_line(a, 1'b0, '0);
    run(2, mk_pass(PASS_REQUEST, 22, REQ_READ_ONCE, a, REQ, 1), result);
    expect_true(result.replay && result.lack == '0, "SLC busy: replayed");
    expect_true(take_q.size() == 0 && dcmd_q.size() == 0 && mem_q.size() == 0,
                "SLC busy: nothing taken");

    // Release the queued commands in order
    slc_dcmd_ready = 1'b1;
    repeat (8) @(posedge clk);
    @(negedge clk);
    expect_true(dcmd_q.size() == 4, "SLC ready: four queued commands sent");
    for (int k = 0; k < 4 && k < dcmd_q.size(); k++) begin
      expect_true(dcmd_q[k].op == SLC_DCMD_READ && dcmd_q[k].addr == line_at(306 + k, 27),
                  "SLC ready: commands in pass order");
    end
    clear_logs();
    refill_resources();
    slc_group(ALLOC_ALL, '0);
  endtask

  // Read misses fill the SLC where the group allows
  task automatic test_slc_fills();
    pass_out_t result;
    pass_out_t first;
    pass_req_t p;
    line_addr_t a;
    line_addr_t v;
    int set;
    int way;
    slc_tag_entry_t [WAYS-1:0] prior;
    logic [PLRU_W-1:0] tree;
    way_mask_t cand;
    $display("tb_tagpipe: SLC fills");
    refill_resources();

    // Lowest allowed invalid way
    slc_group(ALLOC_ALL, 16'h00f6);
    a   = line_at(320, 31);
    set = slc_set_of(a);
    place(320, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][0] = slc_line(slc_other(a, 1), 1'b0, '0);
    slc_mem[set][1] = slc_line(slc_other(a, 2), 1'b0, '0);
    prior = slc_mem[set];
    tree = 15'h0f0f;
    seed_slc_plru(set, tree);
    p = mk_pass(PASS_REQUEST, 20, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, first);
    expect_true(mem_q.size() == 1 && !mem_q[0].write && dcmd_q.size() == 0,
                "fill: memory read, no command yet");
    expect_true(first.then_result && first.exp_mem && first.ctx.fill && !first.exp_slc,
                "fill: result pass after the memory data");
    expect_slc_row(set, prior, -1, '0, 1'b0, "fill request");
    run_result(p, first, 1'b0, '0, 1'b0, RESP_I, result);
    expect_cmd(0, SLC_DCMD_WRITE, 2, a, 1'b1, first.line, "fill");
    expect_true(dcmd_q.size() == 1 && mem_q.size() == 0, "fill: one WRITE, no memory command");
    expect_true(result.then_compdata && result.resp == RESP_UC && result.exp_slc,
                "fill: CompData UC after the WRITE");
    expect_true(result.slc_lock && result.slc_way == way_t'(2), "fill: way locked");
    expect_slc_row(set, prior, 2, slc_line(a, 1'b0, '0), 1'b1, "fill");
    expect_true(slcp_mem[set][PLRU_W-1:0] == ref_touch(tree, 2), "fill: pLRU turned from way 2");

    // Victim-only and none groups, and an empty mask, read memory without a fill
    for (int k = 0; k < 3; k++) begin
      a   = line_at(321 + k, 32);
      set = slc_set_of(a);
      place(321 + k, 0, '0);
      slc_mem[set] = '0;
      if (k == 0) slc_group(ALLOC_VICTIM, '1);
      else if (k == 1) slc_group(ALLOC_NONE, '1);
      else slc_group(ALLOC_ALL, '0);
      run(2, mk_pass(PASS_REQUEST, 21, REQ_READ_CLEAN, a, REQ, 1), result);
      expect_true(
          mem_q.size() == 1 && result.then_compdata && !result.ctx.fill && dcmd_q.size() == 0,
          $sformatf("no fill under group setting %0d", k));
    end

    // The requester's group decides
    cfg.group_of[REQ] = 2'd2;
    cfg.policy[2] = ALLOC_ALL;
    cfg.way_mask[2] = 16'h8000;
    slc_group(ALLOC_NONE, '0);
    a   = line_at(324, 33);
    set = slc_set_of(a);
    place(324, 0, '0);
    slc_mem[set] = '0;
    prior = slc_mem[set];
    p = mk_pass(PASS_REQUEST, 22, REQ_READ_ONCE, a, REQ, 1);
    run(2, p, first);
    expect_true(first.ctx.fill, "group 2: fill asked for");
    run_result(p, first, 1'b0, '0, 1'b0, RESP_I, result);
    expect_cmd(0, SLC_DCMD_WRITE, 15, a, 1'b1, first.line, "group 2 fill");
    expect_true(result.resp == RESP_I, "group 2 fill: CompData I");
    expect_slc_row(set, prior, 15, slc_line(a, 1'b0, '0), 1'b1, "group 2 fill");
    cfg.group_of[REQ] = 2'd0;

    // Every allowed way valid: pLRU among the unlocked ones, clean victim dropped
    slc_group(ALLOC_ALL, 16'h0f00);
    a   = line_at(325, 34);
    set = slc_set_of(a);
    place(325, 0, '0);
    slc_mem[set] = '0;
    for (int w = 8; w < 12; w++) slc_mem[set][w] = slc_line(slc_other(a, w), 1'b0, '0);
    prior = slc_mem[set];
    tree  = 15'h1234;
    seed_slc_plru(set, tree);
    slc_lock_tab[set] = 16'h0500;
    cand = 16'h0a00;
    way = ref_victim(tree, cand);
    p = mk_pass(PASS_REQUEST, 23, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, first);
    run_result(p, first, 1'b0, '0, 1'b0, RESP_I, result);
    expect_true(dcmd_q.size() == 1 && mem_q.size() == 0, "clean victim: WRITE alone");
    expect_cmd(0, SLC_DCMD_WRITE, way, a, 1'b1, first.line, "clean victim");
    expect_slc_row(set, prior, way, slc_line(a, 1'b0, '0), 1'b1, "clean victim");

    // Dirty victim: VICTIM, then WRITE, and a memory write that waits for the data
    a   = line_at(326, 35);
    set = slc_set_of(a);
    place(326, 0, '0);
    slc_mem[set] = '0;
    for (int w = 8; w < 12; w++) slc_mem[set][w] = slc_line(slc_other(a, w), 1'b1, '0);
    prior = slc_mem[set];
    seed_slc_plru(set, tree);
    slc_lock_tab[set] = 16'h0500;
    way = ref_victim(tree, cand);
    v = slc_other(a, way);
    p = mk_pass(PASS_REQUEST, 24, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, first);
    run_result(p, first, 1'b0, '0, 1'b0, RESP_I, result);
    expect_true(dcmd_q.size() == 2 && take_q.size() == 1, "dirty victim: two commands, one line");
    if (take_q.size() == 1) begin
      expect_cmd(0, SLC_DCMD_VICTIM, way, v, 1'b0, take_q[0].line, "dirty victim");
      expect_cmd(1, SLC_DCMD_WRITE, way, a, 1'b1, first.line, "dirty victim");
      expect_true(
          mem_q.size() == 1 && mem_q[0].write && mem_q[0].full && mem_q[0].data_pending &&
                      mem_q[0].addr == v && mem_q[0].line == take_q[0].line,
          "dirty victim: memory write of the victim line");
    end
    expect_true(result.has_line && result.line == first.line && !result.line_handed,
                "dirty victim: entry keeps its own line");
    expect_slc_row(set, prior, way, slc_line(a, 1'b0, '0), 1'b1, "dirty victim");

    // No write slot for the dirty victim: the fill is skipped
    a   = line_at(327, 36);
    set = slc_set_of(a);
    place(327, 0, '0);
    slc_mem[set] = '0;
    for (int w = 8; w < 12; w++) slc_mem[set][w] = slc_line(slc_other(a, w), 1'b1, '0);
    prior = slc_mem[set];
    slc_lock_tab[set] = '0;
    p = mk_pass(PASS_REQUEST, 25, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, first);
    wr_slots = 0;
    run_result(p, first, 1'b0, '0, 1'b0, RESP_I, result);
    expect_true(
        !result.replay && result.then_compdata && result.resp == RESP_UC &&
                    !result.exp_slc && dcmd_q.size() == 0 && mem_q.size() == 0,
        "no write slot: CompData without a fill");
    expect_slc_row(set, prior, -1, '0, 1'b0, "no write slot");
    wr_slots = MEM_WR_MAX;

    // Every allowed way locked: the fill is skipped
    a = line_at(328, 37);
    set = slc_set_of(a);
    place(328, 0, '0);
    slc_mem[set] = '0;
    for (int w = 8; w < 12; w++) slc_mem[set][w] = slc_line(slc_other(a, w), 1'b0, '0);
    slc_lock_tab[set] = 16'h0f00;
    p = mk_pass(PASS_REQUEST, 26, REQ_READ_SHARED, a, REQ, 1);
    run(2, p, first);
    run_result(p, first, 1'b0, '0, 1'b0, RESP_I, result);
    expect_true(result.then_compdata && dcmd_q.size() == 0 && slcw_set_q.size() == 0,
                "all ways locked: no fill");
    slc_lock_tab[set] = '0;

    // ReadUnique whose memory read went with the snoop fills in its result pass
    slc_group(ALLOC_ALL, 16'h0003);
    a   = line_at(329, 38);
    set = slc_set_of(a);
    place(329, 2, entry_of(SF_SHARED, bit_of(SH1), 0, a));
    slc_mem[set] = '0;
    prior = slc_mem[set];
    p = mk_pass(PASS_REQUEST, 27, REQ_READ_UNIQUE, a, REQ, 1);
    run(2, p, first);
    expect_true(first.ctx.mem_rd && mem_q.size() == 1, "ReadUnique miss: read beside the snoop");
    run_result(p, first, 1'b1, snp_res('0, 1'b0, 1'b0, RESP_I, 0), 1'b0, RESP_I, result);
    expect_cmd(0, SLC_DCMD_WRITE, 0, a, 1'b1, first.line, "ReadUnique fill");
    expect_true(result.then_compdata && result.resp == RESP_UC, "ReadUnique fill: CompData UC");
    expect_slc_row(set, prior, 0, slc_line(a, 1'b0, '0), 1'b1, "ReadUnique fill");
    slc_group(ALLOC_ALL, '0);
  endtask

  // Data the slice takes updates a hit or is allocated by policy
  task automatic test_slc_writes();
    pass_out_t result;
    pass_out_t first;
    pass_req_t p;
    line_addr_t a;
    int set;
    slc_tag_entry_t [WAYS-1:0] prior;
    $display("tb_tagpipe: SLC updates and allocation of taken data");
    refill_resources();
    slc_group(ALLOC_ALL, '1);

    // Full write hit: WRITE, the line turns dirty and its poison clears
    a   = line_at(340, 41);
    set = slc_set_of(a);
    place(340, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][6] = slc_line(a, 1'b0, 8'h10);
    prior = slc_mem[set];
    p = mk_pass(PASS_REQUEST, 30, REQ_WRITE_UNIQUE_FULL, a, REQ, 1);
    run(2, p, first);
    run_result(p, first, 1'b0, '0, 1'b1, RESP_I, result);
    expect_true(mem_q.size() == 0 && result.exp_slc && !result.line_handed && result.has_line,
                "write hit: no memory write");
    expect_cmd(0, SLC_DCMD_WRITE, 6, a, 1'b1, first.line, "write hit");
    expect_slc_row(set, prior, 6, slc_line(a, 1'b1, '0), 1'b1, "write hit");

    // The same line written again: the row has not changed, so it is not written
    prior = slc_mem[set];
    run(2, p, first);
    run_result(p, first, 1'b0, '0, 1'b1, RESP_I, result);
    expect_cmd(0, SLC_DCMD_WRITE, 6, a, 1'b1, first.line, "second write hit");
    expect_slc_row(set, prior, -1, '0, 1'b0, "second write hit");

    // Partial write hit merges and keeps the poison bits
    a   = line_at(341, 42);
    set = slc_set_of(a);
    place(341, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][1] = slc_line(a, 1'b1, 8'h01);
    prior = slc_mem[set];
    p = mk_pass(PASS_REQUEST, 31, REQ_WRITE_UNIQUE_PTL, a, REQ, 1);
    run(2, p, first);
    run_result(p, first, 1'b0, '0, 1'b1, RESP_I, result);
    expect_true(mem_q.size() == 0, "partial write hit: no memory write");
    expect_cmd(0, SLC_DCMD_WRITE, 1, a, 1'b1, first.line, "partial write hit");
    expect_slc_row(set, prior, -1, '0, 1'b0, "partial write hit");

    // Partial write miss goes to memory and is never allocated
    a   = line_at(342, 43);
    set = slc_set_of(a);
    place(342, 0, '0);
    slc_mem[set] = '0;
    p = mk_pass(PASS_REQUEST, 32, REQ_WRITE_NO_SNP_PTL, a, REQ, 1);
    run(2, p, first);
    run_result(p, first, 1'b0, '0, 1'b1, RESP_I, result);
    expect_true(
        mem_q.size() == 1 && mem_q[0].write && !mem_q[0].full && dcmd_q.size() == 0 &&
                    result.line_handed,
        "partial write miss: memory write");

    // Full write miss: allocated under all, written to memory under victim only
    for (int k = 0; k < 2; k++) begin
      a   = line_at(343 + k, 44);
      set = slc_set_of(a);
      place(343 + k, 0, '0);
      slc_mem[set] = '0;
      prior = slc_mem[set];
      slc_group(k == 0 ? ALLOC_ALL : ALLOC_VICTIM, '1);
      p = mk_pass(PASS_REQUEST, 33, REQ_WRITE_UNIQUE_FULL, a, REQ, 1);
      run(2, p, first);
      run_result(p, first, 1'b0, '0, 1'b1, RESP_I, result);
      if (k == 0) begin
        expect_true(mem_q.size() == 0 && result.exp_slc, "full write miss: allocated");
        expect_cmd(0, SLC_DCMD_WRITE, 0, a, 1'b1, first.line, "full write miss");
        expect_slc_row(set, prior, 0, slc_line(a, 1'b1, '0), 1'b1, "full write miss");
      end else begin
        expect_true(mem_q.size() == 1 && mem_q[0].write && dcmd_q.size() == 0,
                    "full write miss, victim only: memory write");
      end
    end

    // Dirty copy-back miss: allocated under victim only, memory under none
    for (int k = 0; k < 2; k++) begin
      a   = line_at(345 + k, 45);
      set = slc_set_of(a);
      place(345 + k, 3, entry_of(SF_UNIQUE, bit_of(REQ), REQ, a));
      slc_mem[set] = '0;
      prior = slc_mem[set];
      slc_group(k == 0 ? ALLOC_VICTIM : ALLOC_NONE, 16'h0030);
      p = mk_pass(PASS_REQUEST, 34, REQ_WRITE_BACK_FULL, a, REQ, 1);
      run(2, p, first);
      run_result(p, first, 1'b0, '0, 1'b1, RESP_UD_PD, result);
      if (k == 0) begin
        expect_true(mem_q.size() == 0 && result.exp_slc, "dirty copy-back miss: allocated");
        expect_cmd(0, SLC_DCMD_WRITE, 4, a, 1'b1, first.line, "dirty copy-back miss");
        expect_slc_row(set, prior, 4, slc_line(a, 1'b1, '0), 1'b1, "dirty copy-back miss");
      end else begin
        expect_true(mem_q.size() == 1 && mem_q[0].write && dcmd_q.size() == 0,
                    "dirty copy-back miss, none: memory write");
      end
    end

    // Clean copy-backs: WriteEvictFull allocates, a clean WriteBackFull does not
    slc_group(ALLOC_VICTIM, '1);
    for (int k = 0; k < 2; k++) begin
      a   = line_at(347 + k, 46);
      set = slc_set_of(a);
      place(347 + k, 3, entry_of(SF_UNIQUE, bit_of(REQ), REQ, a));
      slc_mem[set] = '0;
      prior = slc_mem[set];
      p = mk_pass(PASS_REQUEST, 35, k == 0 ? REQ_WRITE_EVICT_FULL : REQ_WRITE_BACK_FULL, a, REQ, 1);
      run(2, p, first);
      run_result(p, first, 1'b0, '0, 1'b1, RESP_UC, result);
      expect_true(mem_q.size() == 0, "clean copy-back: no memory write");
      if (k == 0) begin
        expect_cmd(0, SLC_DCMD_WRITE, 0, a, 1'b1, first.line, "WriteEvictFull");
        expect_slc_row(set, prior, 0, slc_line(a, 1'b0, '0), 1'b1, "WriteEvictFull");
      end else begin
        expect_true(dcmd_q.size() == 0 && slcw_set_q.size() == 0, "clean WriteBackFull dropped");
      end
    end

    // Dirty snoop data of a CleanUnique updates a hit
    slc_group(ALLOC_ALL, '1);
    a   = line_at(349, 47);
    set = slc_set_of(a);
    place(349, 3, entry_of(SF_OWNED, bit_of(REQ) | bit_of(OWN), OWN, a));
    slc_mem[set] = '0;
    slc_mem[set][11] = slc_line(a, 1'b0, '0);
    prior = slc_mem[set];
    p = mk_pass(PASS_REQUEST, 36, REQ_CLEAN_UNIQUE, a, REQ, 1);
    run(2, p, first);
    run_result(p, first, 1'b1, snp_res('0, 1'b1, 1'b1, RESP_I, OWN), 1'b0, RESP_I, result);
    expect_true(mem_q.size() == 0 && result.then_comp && result.exp_slc,
                "CleanUnique dirty data: SLC updated");
    expect_cmd(0, SLC_DCMD_WRITE, 11, a, 1'b1, first.line, "CleanUnique dirty data");
    expect_slc_row(set, prior, 11, slc_line(a, 1'b1, '0), 1'b1, "CleanUnique dirty data");
    slc_group(ALLOC_ALL, '0);
  endtask

  // Cache maintenance, maintenance passes and back-invalidation data
  task automatic test_slc_maint();
    pass_out_t result;
    pass_out_t first;
    pass_req_t p;
    line_addr_t a;
    int set;
    slc_tag_entry_t [WAYS-1:0] prior;
    slc_tag_entry_t changed;
    $display("tb_tagpipe: SLC maintenance");
    refill_resources();

    // CleanShared writes the dirty copy to memory through a VICTIM and keeps it clean
    a   = line_at(360, 51);
    set = slc_set_of(a);
    place(360, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][13] = slc_line(a, 1'b1, '0);
    prior = slc_mem[set];
    run(2, mk_pass(PASS_REQUEST, 40, REQ_CLEAN_SHARED, a, REQ, 1), result);
    expect_true(result.then_comp && !result.exp_slc && take_q.size() == 1, "CleanShared: Comp");
    if (take_q.size() == 1) begin
      expect_cmd(0, SLC_DCMD_VICTIM, 13, a, 1'b0, take_q[0].line, "CleanShared");
      expect_true(
          mem_q.size() == 1 && mem_q[0].write && mem_q[0].data_pending &&
                      mem_q[0].addr == a && mem_q[0].line == take_q[0].line,
          "CleanShared: memory write of the SLC copy");
    end
    expect_slc_row(set, prior, 13, slc_line(a, 1'b0, '0), 1'b1, "CleanShared");

    // CleanInvalid of a clean copy only drops it
    a   = line_at(361, 52);
    set = slc_set_of(a);
    place(361, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][2] = slc_line(a, 1'b0, '0);
    prior = slc_mem[set];
    run(2, mk_pass(PASS_REQUEST, 41, REQ_CLEAN_INVALID, a, REQ, 1), result);
    expect_true(dcmd_q.size() == 0 && mem_q.size() == 0 && result.then_comp,
                "CleanInvalid clean: nothing written");
    expect_slc_row(set, prior, 2, '0, 1'b1, "CleanInvalid clean");

    // CleanInvalid of a dirty copy writes it back and drops it
    a   = line_at(367, 57);
    set = slc_set_of(a);
    place(367, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][8] = slc_line(a, 1'b1, '0);
    prior = slc_mem[set];
    run(2, mk_pass(PASS_REQUEST, 43, REQ_CLEAN_INVALID, a, 20, 0), result);
    expect_true(result.then_comp && take_q.size() == 1, "CleanInvalid dirty: Comp");
    if (take_q.size() == 1) begin
      expect_cmd(0, SLC_DCMD_VICTIM, 8, a, 1'b0, take_q[0].line, "CleanInvalid dirty");
      expect_true(
          mem_q.size() == 1 && mem_q[0].write && mem_q[0].data_pending &&
                      mem_q[0].addr == a && mem_q[0].line == take_q[0].line,
          "CleanInvalid dirty: memory write of the SLC copy");
    end
    expect_slc_row(set, prior, 8, '0, 1'b1, "CleanInvalid dirty");

    // MakeInvalid drops a dirty copy without writing it
    a   = line_at(362, 53);
    set = slc_set_of(a);
    place(362, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][2] = slc_line(a, 1'b1, '0);
    prior = slc_mem[set];
    run(2, mk_pass(PASS_REQUEST, 42, REQ_MAKE_INVALID, a, 20, 0), result);
    expect_true(dcmd_q.size() == 0 && mem_q.size() == 0, "MakeInvalid: nothing written");
    expect_slc_row(set, prior, 2, '0, 1'b1, "MakeInvalid");

    // Poison bits set only while the way holds the line, and a row already poisoned is
    // not written again
    for (int k = 0; k < 3; k++) begin
      a = line_at(363, 54);
      set = slc_set_of(a);
      slc_mem[set] = '0;
      slc_mem[set][5] = slc_line(a, 1'b0, (k == 2) ? 8'h31 : 8'h01);
      prior = slc_mem[set];
      clear_logs();
      @(negedge clk);
      maint_valid = 1'b1;
      maint = '0;
      maint.kind = MAINT_POISON;
      maint.set = SLC_SET_W_MAX'(set);
      maint.way = 4'd5;
      maint.addr = (k != 1) ? a : slc_other(a, 3);
      maint.bad = 8'h30;
      do @(posedge clk); while (!maint_ready);
      @(negedge clk);
      maint_valid = 1'b0;
      repeat (8) @(negedge clk);
      changed = slc_line(a, 1'b0, 8'h31);
      expect_slc_row(set, prior, 5, changed, k == 0, $sformatf("poison pass %0d", k));
      expect_true(out_q.size() == 0 && dcmd_q.size() == 0 && vbd_q.size() == 0,
                  "poison pass: no outcome, command or victim done");
    end

    // Scrub steps: a valid unlocked way is scrubbed, a locked or invalid one is not
    for (int k = 0; k < 3; k++) begin
      a = line_at(364, 55);
      set = slc_set_of(a);
      slc_mem[set] = '0;
      if (k != 2) slc_mem[set][9] = slc_line(a, 1'b1, '0);
      slc_lock_tab[set] = (k == 1) ? 16'h0200 : '0;
      clear_logs();
      @(negedge clk);
      maint_valid = 1'b1;
      maint = '0;
      maint.kind = MAINT_SCRUB;
      maint.set = SLC_SET_W_MAX'(set);
      maint.way = 4'd9;
      do @(posedge clk); while (!maint_ready);
      @(negedge clk);
      maint_valid = 1'b0;
      repeat (8) @(negedge clk);
      if (k == 0) begin
        expect_true(dcmd_q.size() == 1, "scrub: one command");
        expect_cmd(0, SLC_DCMD_SCRUB, 9, a, 1'b0, '0, "scrub");
      end else begin
        expect_true(dcmd_q.size() == 0, $sformatf("scrub step %0d: no command", k));
      end
      expect_true(slcw_set_q.size() == 0 && out_q.size() == 0 && vbd_q.size() == 0,
                  "scrub: no row write, outcome or victim done");
      slc_lock_tab[set] = '0;
    end

    // Back-invalidation data updates the SLC line it hits, and memory is not written
    a = line_at(365, 56);
    set = slc_set_of(a);
    slc_mem[set] = '0;
    slc_mem[set][14] = slc_line(a, 1'b0, '0);
    prior = slc_mem[set];
    vb_live[6] = 1'b1;
    vb_line_addr[6] = a;
    clear_logs();
    @(negedge clk);
    vpass_valid = 1'b1;
    vpass = '{
        vb: 6,
        addr: a,
        got_data: 1'b1,
        data_pd: 1'b1,
        line: 6'd33,
        owner: '0,
        data_ptl: 1'b0
    };
    @(negedge clk);
    while (accept_q.size() == 0) @(negedge clk);
    vpass_valid = 1'b0;
    repeat (8) @(negedge clk);
    expect_true(mem_q.size() == 0 && vbd_q.size() == 1 && vbd_q[0] == vb_id_t'(6),
                "back-invalidation data kept from memory");
    expect_cmd(0, SLC_DCMD_WRITE, 14, a, 1'b0, 6'd33, "back-invalidation hit");
    expect_slc_row(set, prior, 14, slc_line(a, 1'b1, '0), 1'b1, "back-invalidation");
    vb_live[6] = 1'b0;
  endtask

  // Offer a victim pass and wait until it has left the pipe
  task automatic victim_pass(input int vb, input line_addr_t addr, input db_line_t line,
                             input bit partial);
    int waited;
    vb_live[vb] = 1'b1;
    vb_line_addr[vb] = addr;
    clear_logs();
    @(negedge clk);
    vpass_valid = 1'b1;
    vpass = '{
        vb: vb_id_t'(vb),
        addr: addr,
        got_data: 1'b1,
        data_pd: 1'b1,
        line: line,
        owner: '0,
        data_ptl: partial
    };
    waited = 0;
    @(negedge clk);
    while (accept_q.size() == 0 && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    expect_true(waited < TIMEOUT, "victim pass taken");
    vpass_valid = 1'b0;
    repeat (8) @(negedge clk);
    expect_true(vbd_q.size() == 1 && vbd_q[0] == vb_id_t'(vb), "victim pass done");
    vb_live[vb] = 1'b0;
  endtask

  // Partial back-invalidation data merges into an SLC hit, and goes to memory as a
  // partial write on a miss, never allocated
  task automatic test_partial_victim();
    line_addr_t a;
    line_addr_t b;
    int set;
    int waited;
    int victim_at;
    int request_at;
    pass_out_t result;
    slc_tag_entry_t [WAYS-1:0] prior;
    $display("tb_tagpipe: partial back-invalidation data");
    refill_resources();
    slc_group(ALLOC_ALL, '1);

    // Hit: WRITE into the way, memory untouched, poison of the granules kept
    a = line_at(480, 71);
    set = slc_set_of(a);
    slc_mem[set] = '0;
    slc_mem[set][14] = slc_line(a, 1'b0, 8'h10);
    prior = slc_mem[set];
    victim_pass(4, a, 6'd35, 1'b1);
    expect_true(mem_q.size() == 0, "partial hit: memory not written");
    expect_cmd(0, SLC_DCMD_WRITE, 14, a, 1'b0, 6'd35, "partial hit");
    expect_true(dcmd_q.size() == 1, "partial hit: one command");
    expect_slc_row(set, prior, 14, slc_line(a, 1'b1, 8'h10), 1'b1, "partial hit");

    // Miss: a whole line is allocated in an empty set, partial data is not
    a = line_at(481, 72);
    set = slc_set_of(a);
    slc_mem[set] = '0;
    victim_pass(5, a, 6'd36, 1'b0);
    expect_true(mem_q.size() == 0 && dcmd_q.size() == 1 && dcmd_q[0].op == SLC_DCMD_WRITE,
                "whole miss: allocated");
    slc_mem[set] = '0;
    prior = slc_mem[set];
    victim_pass(5, a, 6'd36, 1'b1);
    expect_true(dcmd_q.size() == 0, "partial miss: no SLC command");
    expect_true(slcw_row_q.size() == 0 || slcw_row_q[0] == prior, "partial miss: not allocated");
    expect_true(
        mem_q.size() == 1 && mem_q[0].write && !mem_q[0].full && mem_q[0].addr == a &&
                mem_q[0].line == 6'd36,
        "partial miss: partial memory write");
    expect_true(dbf_q.size() == 0, "partial miss: no fence marking outside a fence");

    // Miss in a fenced set: the data buffer marks the line for the fence
    a   = line_at(482, 73);
    b   = slc_other(a, 1);
    set = slc_set_of(a);
    place(482, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][2] = slc_line(a, 1'b0, '0);
    slc_inj_double[set] = 16'h0004;
    run(2, mk_pass(PASS_REQUEST, 40, REQ_READ_ONCE, a, REQ, 1), result);
    repeat (2) @(negedge clk);
    expect_true(fence_any, "set fenced");
    victim_pass(6, b, 6'd37, 1'b1);
    expect_true(
        mem_q.size() == 1 && mem_q[0].write && !mem_q[0].full && mem_q[0].addr == b &&
                mem_q[0].line == 6'd37 && dcmd_q.size() == 0,
        "fenced partial miss: partial memory write");
    expect_true(dbf_q.size() == 1 && dbf_q[0] == 6'd37, "fenced partial miss: line marked");
    @(negedge clk);
    fence_clear = 1'b1;
    @(negedge clk);
    fence_clear = 1'b0;

    // No command room: the partial pass waits, and requests wait behind it
    slc_dcmd_ready = 1'b0;
    for (int k = 0; k < 4; k++) begin
      a   = line_at(484 + k, 74);
      set = slc_set_of(a);
      place(484 + k, 0, '0);
      slc_mem[set] = '0;
      slc_mem[set][1] = slc_line(a, 1'b0, '0);
      run(2, mk_pass(PASS_REQUEST, 41 + k, REQ_READ_ONCE, a, REQ, 1), result);
      expect_true(!result.replay && result.exp_slc, "SLC not ready: command queued");
    end
    a = line_at(490, 75);
    set = slc_set_of(a);
    slc_mem[set] = '0;
    slc_mem[set][9] = slc_line(a, 1'b1, '0);
    prior = slc_mem[set];
    b = line_at(491, 75);
    place(491, 0, '0);
    slc_mem[slc_set_of(b)] = '0;
    vb_live[7] = 1'b1;
    vb_line_addr[7] = a;
    clear_logs();
    @(negedge clk);
    vpass_valid = 1'b1;
    vpass = '{
        vb: 7,
        addr: a,
        got_data: 1'b1,
        data_pd: 1'b1,
        line: 6'd38,
        owner: '0,
        data_ptl: 1'b1
    };
    preq_valid = 1'b1;
    preq = mk_pass(PASS_REQUEST, 45, REQ_READ_ONCE, b, REQ, 1);
    repeat (12) @(negedge clk);
    expect_true(accept_q.size() == 0, "no command room: partial pass and request wait");
    slc_dcmd_ready = 1'b1;
    victim_at = -1;
    request_at = -1;
    waited = 0;
    while ((victim_at < 0 || request_at < 0) && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
      foreach (accept_q[i]) begin
        if (accept_q[i].port == 1 && victim_at < 0) begin
          victim_at   = accept_q[i].cycle;
          vpass_valid = 1'b0;
        end
        if (accept_q[i].port == 2 && request_at < 0) begin
          request_at = accept_q[i].cycle;
          preq_valid = 1'b0;
        end
      end
    end
    repeat (10) @(negedge clk);
    expect_true(victim_at >= 0 && request_at > victim_at, $sformatf(
                "partial pass taken at %0d, request at %0d", victim_at, request_at));
    expect_true(vbd_q.size() == 1 && vbd_q[0] == vb_id_t'(7), "no command room: victim pass done");
    expect_true(dcmd_q.size() >= 5, "no command room: queued commands and the WRITE sent");
    if (dcmd_q.size() >= 5) begin
      dcmd_q = dcmd_q[4:$];
      expect_cmd(0, SLC_DCMD_WRITE, 9, a, 1'b0, 6'd38, "no command room: merge");
    end
    foreach (mem_q[i]) begin
      expect_true(!(mem_q[i].write && mem_q[i].addr == a), "no command room: memory not written");
    end
    vb_live[7] = 1'b0;
    clear_logs();
    refill_resources();
    slc_group(ALLOC_ALL, '0);
  endtask

  // Offer a containment pass and wait until it has left the pipe
  task automatic contain_pass(input line_addr_t addr);
    int waited;
    clear_logs();
    @(negedge clk);
    contain_valid = 1'b1;
    contain_addr = addr;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!contain_ready && waited < TIMEOUT);
    expect_true(waited < TIMEOUT, "containment pass taken");
    @(negedge clk);
    contain_valid = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  // A containment pass degrades the line's SF set, fences its SLC set and drops the
  // line's SLC copy without a write-back
  task automatic test_contain();
    pass_out_t result;
    line_addr_t a;
    line_addr_t b;
    int set;
    slc_tag_entry_t [WAYS-1:0] prior;
    slc_tag_entry_t [WAYS-1:0] want;
    $display("tb_tagpipe: containment passes");
    refill_resources();
    slc_group(ALLOC_ALL, '1);

    // Dirty SLC copy: dropped, nothing written back, no outcome
    a   = line_at(492, 81);
    set = slc_set_of(a);
    place(492, 3, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    slc_mem[set] = '0;
    slc_mem[set][5] = slc_line(a, 1'b1, '0);
    slc_mem[set][6] = slc_line(slc_other(a, 1), 1'b1, '0);
    prior = slc_mem[set];
    degrade_count = 0;
    expect_true(!fence_any, "no fence before the containment pass");
    contain_pass(a);
    expect_slc_row(set, prior, 5, '0, 1'b1, "containment");
    expect_true(dcmd_q.size() == 0 && mem_q.size() == 0 && snp_q.size() == 0,
                "containment: no command, write-back or snoop");
    expect_true(out_q.size() == 0 && vbd_q.size() == 0 && take_q.size() == 0,
                "containment: no outcome, victim done or line taken");
    expect_true(degrade_count == 1 && degraded_set[a[SF_SET_W-1:0]], "containment: set degraded");
    expect_true(fence_any && !fence_all, "containment: set fenced");

    // A read in the fenced set that misses is poisoned and not allocated
    b = line_addr_t'(longint'(a) + longint'(SLC_SETS));
    place(int'(b[SF_SET_W-1:0]), 0, '0);
    run(2, mk_pass(PASS_REQUEST, 60, REQ_READ_ONCE, b, REQ, 1), result);
    expect_true(result.resp_err == RESP_ERR_DERR && !result.ctx.fill && mem_q.size() == 1,
                "read after the containment: DERR, no fill");

    // Miss in the SLC: the row is left alone
    a   = line_at(493, 82);
    set = slc_set_of(a);
    place(493, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][2] = slc_line(slc_other(a, 1), 1'b0, '0);
    prior = slc_mem[set];
    degrade_count = 0;
    contain_pass(a);
    expect_slc_row(set, prior, -1, '0, 1'b0, "containment of a miss");
    expect_true(degrade_count == 1 && degraded_set[a[SF_SET_W-1:0]],
                "containment of a miss: set degraded");

    // A tag error and an SF error found by the containment pass itself: one fence, one
    // degrade, and the clean line with the bad tag dropped with the contained line
    a   = line_at(494, 83);
    set = slc_set_of(a);
    place(494, 1, entry_of(SF_UNIQUE, bit_of(OWN), OWN, a));
    inj_double[a[SF_SET_W-1:0]] = way_mask_t'(1 << 4);
    slc_mem[set] = '0;
    slc_mem[set][0] = slc_line(a, 1'b1, '0);
    slc_mem[set][1] = slc_line(slc_other(a, 1), 1'b1, '0);
    slc_mem[set][3] = slc_line(slc_other(a, 2), 1'b0, '0);
    slc_inj_double[set] = 16'h0002;
    want = '0;
    degrade_count = 0;
    contain_pass(a);
    expect_true(slcw_set_q.size() == 1 && slcw_row_q.size() == 1 && slcw_row_q[0] == want,
                "containment with a tag error: contained and bad lines dropped");
    expect_true(degrade_count == 1, "containment with an SF error: one degrade");

    // Eight more sets fill the fence table, and the whole SLC is fenced
    for (int k = 0; k < 8; k++) begin
      a = line_at(495 + k, 84);
      place(495 + k, 0, '0);
      slc_mem[slc_set_of(a)] = '0;
      contain_pass(a);
    end
    expect_true(fence_all, "containment passes overflow the fence table");

    // Clear the fences and the degraded sets
    @(negedge clk);
    fence_clear = 1'b1;
    @(negedge clk);
    fence_clear = 1'b0;
    for (int k = 492; k < 503; k++) degraded_set[k] = 1'b0;
    clear_logs();
    refill_resources();
    slc_group(ALLOC_ALL, '0);
  endtask

  // A double-bit error in a tag keeps only the dirty good lines and fences the set
  task automatic test_slc_fences();
    pass_out_t result;
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;
    line_addr_t d;
    int set;
    slc_tag_entry_t [WAYS-1:0] want;
    $display("tb_tagpipe: SLC tag errors and fences");
    refill_resources();
    slc_group(ALLOC_ALL, '1);
    expect_true(!fence_any && !fence_all, "no fence after reset");

    a   = line_at(370, 61);
    b   = slc_other(a, 1);
    c   = slc_other(a, 2);
    d   = slc_other(a, 3);
    set = slc_set_of(a);
    place(370, 0, '0);
    slc_mem[set] = '0;
    slc_mem[set][0] = slc_line(a, 1'b0, '0);
    slc_mem[set][1] = slc_line(b, 1'b1, '0);
    slc_mem[set][2] = slc_line(c, 1'b1, '0);
    slc_mem[set][3] = slc_line(d, 1'b0, '0);
    slc_inj_double[set] = 16'h0004;
    want = '0;
    want[1] = slc_mem[set][1];

    // The clean line read in the pass that finds the error comes from memory with DERR
    run(2, mk_pass(PASS_REQUEST, 44, REQ_READ_SHARED, a, REQ, 1), result);
    expect_true(mem_q.size() == 1 && !mem_q[0].write && dcmd_q.size() == 0,
                "tag error: clean line dropped, memory read");
    expect_true(result.then_compdata && !result.ctx.fill && result.resp_err == RESP_ERR_DERR,
                "tag error: CompData with DERR, no fill");
    expect_true(slcw_set_q.size() == 1 && slcw_row_q.size() == 1 && slcw_row_q[0] == want,
                "tag error: row keeps only the dirty good line");
    repeat (2) @(negedge clk);
    expect_true(fence_any && !fence_all, "set fenced");

    // The dirty line kept is still served
    place(370, 0, '0);
    run(2, mk_pass(PASS_REQUEST, 45, REQ_READ_ONCE, b, REQ, 1), result);
    expect_cmd(0, SLC_DCMD_READ, 1, b, 1'b1, (take_q.size() != 0) ? take_q[0].line : '0,
               "fenced hit");
    expect_true(result.resp_err == RESP_ERR_OK && mem_q.size() == 0, "fenced hit: OK");

    // Another miss in the fenced set is poisoned and not allocated
    place(370, 0, '0);
    run(2, mk_pass(PASS_REQUEST, 46, REQ_READ_ONCE, d, REQ, 1), result);
    expect_true(result.resp_err == RESP_ERR_DERR && !result.ctx.fill && mem_q.size() == 1,
                "fenced miss: DERR, no fill");
    place(370, 0, '0);
    run(2, mk_pass(PASS_REQUEST, 47, REQ_WRITE_UNIQUE_FULL, d, REQ, 1), result);
    run_result(mk_pass(PASS_REQUEST, 47, REQ_WRITE_UNIQUE_FULL, d, REQ, 1), result, 1'b0, '0, 1'b1,
               RESP_I, result);
    expect_true(mem_q.size() == 1 && mem_q[0].write && dcmd_q.size() == 0,
                "fenced write miss: memory, no allocation");

    // Eight more sets fill the table and fence the whole SLC
    for (int k = 0; k < 8; k++) begin
      a   = line_at(371 + k, 62);
      set = slc_set_of(a);
      place(371 + k, 0, '0);
      slc_mem[set] = '0;
      slc_mem[set][5] = slc_line(a, 1'b0, '0);
      slc_inj_double[set] = 16'h0020;
      run(2, mk_pass(PASS_REQUEST, 48, REQ_READ_ONCE, a, REQ, 1), result);
      expect_true(result.resp_err == RESP_ERR_DERR, $sformatf("tag error %0d: DERR", k));
    end
    repeat (2) @(negedge clk);
    expect_true(fence_all, "table overflow fences the whole SLC");
    a = line_at(390, 63);
    place(390, 0, '0);
    slc_mem[slc_set_of(a)] = '0;
    run(2, mk_pass(PASS_REQUEST, 49, REQ_READ_ONCE, a, REQ, 1), result);
    expect_true(result.resp_err == RESP_ERR_DERR, "whole SLC fenced: miss gets DERR");

    // The clear command lifts every fence
    @(negedge clk);
    fence_clear = 1'b1;
    @(negedge clk);
    fence_clear = 1'b0;
    expect_true(!fence_any && !fence_all, "fences cleared");
    run(2, mk_pass(PASS_REQUEST, 50, REQ_READ_ONCE, a, REQ, 1), result);
    expect_true(result.resp_err == RESP_ERR_OK && result.ctx.fill, "after the clear: fill again");
    slc_group(ALLOC_ALL, '0);
  endtask

  // Random traffic: a small tracker model drives both ports, and every pass is
  // checked against the hazard rules and its own outcome

  localparam int RAND_ENTRIES = 16;
  localparam int RAND_SETS = 6;
  localparam int RAND_TAGS = 24;
  localparam int RAND_CYCLES = 4000;
  localparam int PIPE_DEPTH = 5;

  typedef enum int {
    ENT_FREE,
    ENT_WANT_REQ,
    ENT_WANT_RESULT,
    ENT_IN_PIPE
  } ent_state_e;

  typedef struct {
    ent_state_e state;
    int delay;
    pass_req_t pass;
    int unsigned accepted;
    bit had_line;
    bit lock_valid;
    int lock_set;
    way_t lock_way;
    bit slc_lock_valid;
    int slc_lock_set;
    way_t slc_lock_way;
  } rand_ent_t;

  const int rand_set_pool[RAND_SETS] = '{320, 321, 322, 324, 336, 352};
  const
  req_op_e
  rand_ops[14] = '{
      REQ_READ_ONCE,
      REQ_READ_CLEAN,
      REQ_READ_SHARED,
      REQ_READ_NOT_SHARED_DIRTY,
      REQ_READ_UNIQUE,
      REQ_CLEAN_UNIQUE,
      REQ_MAKE_UNIQUE,
      REQ_EVICT,
      REQ_WRITE_BACK_FULL,
      REQ_WRITE_CLEAN_FULL,
      REQ_WRITE_UNIQUE_PTL,
      REQ_WRITE_UNIQUE_FULL,
      REQ_CLEAN_SHARED,
      REQ_CLEAN_INVALID
  };

  bit random_on;
  bit random_new;
  rand_ent_t rent[RAND_ENTRIES];
  int vb_timer[VB_ENTRIES];
  db_line_t vb_line[VB_ENTRIES];
  bit vb_pass_wanted[VB_ENTRIES];
  int snoops_expected[TRK_ENTRIES];
  int snoops_seen[OWNERS];
  int unsigned recent_cycle[PIPE_DEPTH];
  int recent_sf_set[PIPE_DEPTH];
  int recent_slc_set[PIPE_DEPTH];
  bit recent_valid[PIPE_DEPTH];
  mem_cmd_t mem_last;
  bit mem_last_valid;
  take_t take_last[$];
  int rand_outcomes;
  int line_owner[DB_LINES];
  int unsigned line_since[DB_LINES];
  always @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (db_take_valid[k]) begin
        line_owner[db_take_line[k]] = int'(db_take_owner[k]);
        line_since[db_take_line[k]] = cycle;
      end
    end
  end
  int rand_retired;
  int slc_expected[TRK_ENTRIES];
  int slc_seen[TRK_ENTRIES];
  int slc_victim_cmds;
  int slc_reads;
  int slc_victim_writes;
  int slc_maint_passes;
  bit slc_wb_last;
  bit maint_taken;
  int slc_lock_set_q[$];
  int slc_lock_way_q[$];
  bit slc_lock_value_q[$];

  function automatic int ent_of(input trk_id_t trk);
    return int'(trk) - 1;
  endfunction

  // Pick a line that no live entry and no victim entry holds
  function automatic line_addr_t free_line();
    line_addr_t addr;
    bit clash;
    do begin
      addr  = line_at(rand_set_pool[$urandom_range(RAND_SETS-1)], $urandom_range(RAND_TAGS - 1));
      clash = 1'b0;
      foreach (rent[e]) begin
        if (rent[e].state != ENT_FREE && rent[e].pass.addr == addr) clash = 1'b1;
      end
      for (int v = 0; v < VB_ENTRIES; v++) begin
        if (vb_live[v] && vb_line_addr[v] == addr) clash = 1'b1;
      end
    end while (clash);
    return addr;
  endfunction

  function automatic void new_request(input int e);
    req_op_e op;
    bit rnf;
    op = rand_ops[$urandom_range(13)];
    rnf = !(op inside {REQ_READ_ONCE, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL}) ||
          ($urandom_range(1) == 0);
    rent[e].pass = mk_pass(PASS_REQUEST, e + 1, op, free_line(), $urandom_range(NUM_RNF - 1), rnf);
    rent[e].state = ENT_WANT_REQ;
    rent[e].delay = $urandom_range(3);
  endfunction

  function automatic snp_result_t random_snoop();
    snp_result_t r;
    r = '0;
    r.kept = rnf_vec_t'($urandom) & rnf_vec_t'($urandom);
    r.got_data = 1'($urandom_range(1));
    r.data_pd = r.got_data && ($urandom_range(2) == 0);
    r.data_resp = r.data_pd ? RESP_I_PD : resp_t'($urandom_range(3));
    r.data_src = rnf_idx_t'($urandom);
    return r;
  endfunction

  // Changes to what the DUT sees, made at the next falling edge to avoid races
  int line_free_q[$];
  int lock_set_q[$];
  int lock_way_q[$];
  bit lock_value_q[$];
  int vb_free_q[$];

  function automatic void lock_change(input int set, input way_t way, input bit value);
    lock_set_q.push_back(set);
    lock_way_q.push_back(int'(way));
    lock_value_q.push_back(value);
  endfunction

  function automatic void slc_lock_change(input int set, input way_t way, input bit value);
    slc_lock_set_q.push_back(set);
    slc_lock_way_q.push_back(int'(way));
    slc_lock_value_q.push_back(value);
  endfunction

  function automatic void retire(input int e);
    if (rent[e].pass.has_line) line_free_q.push_back(int'(rent[e].pass.line));
    if (rent[e].lock_valid) lock_change(rent[e].lock_set, rent[e].lock_way, 1'b0);
    if (rent[e].slc_lock_valid) slc_lock_change(rent[e].slc_lock_set, rent[e].slc_lock_way, 1'b0);
    rent[e].lock_valid = 1'b0;
    rent[e].slc_lock_valid = 1'b0;
    rent[e].state = ENT_FREE;
    rand_retired++;
  endfunction

  // Outcomes, commands and hazards
  always @(posedge clk) begin
    if (random_on) begin
      // Same-set hold over the five stages behind S1
      for (int port = 0; port < 3; port += 2) begin
        logic taken;
        pass_req_t p;
        taken = (port == 0) ? (pres_valid && pres_ready) : (preq_valid && preq_ready);
        p = (port == 0) ? pres : preq;
        if (taken) begin
          for (int i = 0; i < PIPE_DEPTH; i++) begin
            if (recent_valid[i] && cycle - recent_cycle[i] <= PIPE_DEPTH) begin
              expect_true(
                  recent_sf_set[i] != int'(p.addr[SF_SET_W-1:0]) &&
                          recent_slc_set[i] != int'(p.addr[SLC_SET_W-1:0]),
                  $sformatf(
                  "set of entry %0d entered the pipe %0d cycles after another",
                  p.trk,
                  cycle - recent_cycle[i]
                  ));
            end
          end
          for (int i = PIPE_DEPTH - 1; i > 0; i--) begin
            recent_valid[i]   = recent_valid[i-1];
            recent_cycle[i]   = recent_cycle[i-1];
            recent_sf_set[i]  = recent_sf_set[i-1];
            recent_slc_set[i] = recent_slc_set[i-1];
          end
          recent_valid[0] = 1'b1;
          recent_cycle[0] = cycle;
          recent_sf_set[0] = int'(p.addr[SF_SET_W-1:0]);
          recent_slc_set[0] = int'(p.addr[SLC_SET_W-1:0]);
          rent[ent_of(p.trk)].state = ENT_IN_PIPE;
          rent[ent_of(p.trk)].accepted = cycle;
          rent[ent_of(p.trk)].had_line = p.has_line;
        end
      end

      // Snoops by owner
      if (snp_valid && snp_ready) snoops_seen[snp.owner]++;

      // Outcome against the commands of its S5 cycle
      if (out_valid) begin
        int e;
        bit mem_mine;
        int takes_mine;
        int takes_none;
        e = ent_of(out.trk);
        rand_outcomes++;
        expect_true(e >= 0 && e < RAND_ENTRIES && rent[e].state == ENT_IN_PIPE,
                    "outcome for an entry with a pass in the pipe");
        expect_true(cycle == rent[e].accepted + PIPE_DEPTH, "outcome five cycles after S1");
        mem_mine   = mem_last_valid && mem_last.trk == out.trk;
        takes_mine = 0;
        takes_none = 0;
        foreach (take_last[i]) begin
          if (take_last[i].owner == owner_t'(out.trk)) takes_mine++;
          if (take_last[i].owner == OWNER_NONE) takes_none++;
        end
        if (out.replay || out.vb_wait) begin
          expect_true(!mem_mine && takes_mine == 0 && takes_none == 0,
                      "cancelled or replayed pass takes nothing");
          rent[e].state = ENT_WANT_REQ;
          rent[e].pass.lacked = out.lack;
          if (out.replay) rent[e].pass.kind = PASS_REPLAY;
          rent[e].delay = 1 + $urandom_range(6);
        end else begin
          expect_true(mem_mine == (out.exp_mem || out.line_handed), $sformatf(
                      "entry %0d: memory command matches the outcome", e));
          if (mem_mine) expect_true(mem_last.write == out.line_handed, "read or write as told");
          expect_true(takes_mine == int'((out.has_line || out.line_handed) && !rent[e].had_line),
                      $sformatf("entry %0d: line taken exactly when the entry gained one", e));
          expect_true(takes_none == int'(slc_wb_last), $sformatf(
                      "entry %0d: a line with no owner taken exactly for an SLC write-back", e));
          if (out.exp_slc) slc_expected[out.trk]++;
          if (out.slc_lock) begin
            if (rent[e].slc_lock_valid) begin
              slc_lock_change(rent[e].slc_lock_set, rent[e].slc_lock_way, 1'b0);
            end
            rent[e].slc_lock_valid = 1'b1;
            rent[e].slc_lock_set   = int'(rent[e].pass.addr[SLC_SET_W-1:0]);
            rent[e].slc_lock_way   = out.slc_way;
            slc_lock_change(rent[e].slc_lock_set, rent[e].slc_lock_way, 1'b1);
          end
          if (out.exp_snoop) snoops_expected[out.trk]++;
          rent[e].pass.ctx = out.ctx;
          rent[e].pass.has_line = out.has_line;
          rent[e].pass.line = out.line;
          rent[e].pass.lacked = '0;
          if (out.sf_lock) begin
            if (rent[e].lock_valid) lock_change(rent[e].lock_set, rent[e].lock_way, 1'b0);
            rent[e].lock_valid = 1'b1;
            rent[e].lock_set   = int'(rent[e].pass.addr[SF_SET_W-1:0]);
            rent[e].lock_way   = out.sf_way;
            lock_change(rent[e].lock_set, rent[e].lock_way, 1'b1);
          end
          if (out.line_handed) line_free_q.push_back(int'(mem_last.line));
          if (out.then_result) begin
            rent[e].state = ENT_WANT_RESULT;
            rent[e].pass.kind = PASS_RESULT;
            rent[e].pass.snp_valid = out.exp_snoop;
            rent[e].pass.snp = random_snoop();
            rent[e].pass.wdata_valid = out.exp_wdata;
            rent[e].pass.wdata.resp = resp_t'($urandom);
            rent[e].delay = $urandom_range(10);
          end else begin
            retire(e);
          end
        end
      end

      // SLC commands by entry, and SLC victims, whose lines memif frees after the write
      if (slc_dcmd_valid && slc_dcmd.trk_valid) slc_seen[slc_dcmd.trk]++;
      if (slc_dcmd_valid && slc_dcmd.op == SLC_DCMD_VICTIM) slc_victim_cmds++;
      if (slc_dcmd_valid && slc_dcmd.op == SLC_DCMD_READ) slc_reads++;
      if (maint_valid && maint_ready) slc_maint_passes++;
      slc_wb_last = mem_valid && mem.data_pending;

      // Free a victim line whose data the SLC takes once its WRITE leaves
      if (slc_dcmd_valid && slc_dcmd.op == SLC_DCMD_WRITE && !slc_dcmd.trk_valid) begin
        line_free_q.push_back(int'(slc_dcmd.line));
      end
      if (slc_wb_last) begin
        slc_victim_writes++;
        line_free_q.push_back(int'(mem.line));
      end

      // Keep the commands of this cycle for the outcome of the next
      mem_last_valid = mem_valid && !(mem.write && mem.trk == '0) && !mem.data_pending;
      mem_last = mem;
      take_last.delete();
      for (int k = 0; k < 2; k++) begin
        if (db_take_valid[k]) take_last.push_back('{cycle, k, db_take_owner[k], db_take_line[k]});
      end
      if (mem_valid && mem.write && mem.trk == '0) db_busy[mem.line] <= 1'b0;
    end
  end

  // Tracker-side drivers, victim entries and resources
  always @(negedge clk) begin
    if (random_on) begin
      int pick;
      foreach (line_free_q[i]) db_busy[line_free_q[i]] = 1'b0;
      foreach (lock_set_q[i]) lock_tab[lock_set_q[i]][lock_way_q[i]] = lock_value_q[i];
      foreach (slc_lock_set_q[i]) begin
        slc_lock_tab[slc_lock_set_q[i]][slc_lock_way_q[i]] = slc_lock_value_q[i];
      end
      slc_lock_set_q.delete();
      slc_lock_way_q.delete();
      slc_lock_value_q.delete();
      foreach (vb_free_q[i]) vb_live[vb_free_q[i]] = 1'b0;
      line_free_q.delete();
      lock_set_q.delete();
      lock_way_q.delete();
      lock_value_q.delete();
      vb_free_q.delete();
      if (pres_valid && rent[ent_of(pres.trk)].state != ENT_WANT_RESULT) pres_valid = 1'b0;
      if (preq_valid && rent[ent_of(preq.trk)].state != ENT_WANT_REQ) preq_valid = 1'b0;
      if (vpass_valid && !vb_pass_wanted[vpass.vb]) vpass_valid = 1'b0;

      foreach (rent[e]) begin
        if (rent[e].delay > 0) rent[e].delay--;
        if (rent[e].state == ENT_FREE && random_new && $urandom_range(3) == 0) new_request(e);
      end

      // Offer one waiting pass per port, holding it until it is taken
      if (!pres_valid) begin
        pick = -1;
        foreach (rent[e]) if (rent[e].state == ENT_WANT_RESULT && rent[e].delay == 0) pick = e;
        if (pick >= 0) begin
          pres_valid = 1'b1;
          pres = rent[pick].pass;
        end
      end
      if (!preq_valid) begin
        pick = -1;
        foreach (rent[e]) begin
          if (rent[e].state == ENT_WANT_REQ && rent[e].delay == 0 && (pick < 0 || $urandom_range(
                  1
              ) == 0)) begin
            pick = e;
          end
        end
        if (pick >= 0) begin
          preq_valid = 1'b1;
          preq = rent[pick].pass;
        end
      end

      // Victim entries: some write data back through a victim pass, the others just leave
      for (int v = 0; v < VB_ENTRIES; v++) begin
        if (vb_live[v] && vb_timer[v] == 0) begin
          vb_timer[v] = -2;
          if ($urandom_range(1) == 0) vb_pass_wanted[v] = 1'b1;
          else vb_timer[v] = 10 + $urandom_range(40);
        end else if (vb_live[v] && vb_timer[v] > 1) begin
          vb_timer[v]--;
        end else if (vb_live[v] && vb_timer[v] == 1) begin
          vb_timer[v] = -1;
          vb_live[v] = 1'b0;
          db_busy[vb_line[v]] = 1'b0;
        end
      end
      if (!vpass_valid) begin
        for (int v = 0; v < VB_ENTRIES; v++) begin
          if (vb_pass_wanted[v] && !vpass_valid) begin
            vpass_valid = 1'b1;
            vpass = '{
                vb: vb_id_t'(v),
                addr: vb_line_addr[v],
                got_data: 1'b1,
                data_pd: 1'b1,
                line: vb_line[v],
                owner: '0,
                data_ptl: 1'b0
            };
          end
        end
      end

      // Resources come and go
      if (rd_slots < MEM_RD_MAX && $urandom_range(2) == 0) rd_slots++;
      if (wr_slots < MEM_WR_MAX && $urandom_range(3) == 0) wr_slots++;
      if ($urandom_range(39) == 0) resv = ($urandom_range(3) == 0) ? 4'($urandom) : '0;
      snp_ready = ($urandom_range(3) != 0);
      slc_dcmd_ready = ($urandom_range(7) != 0);

      // Maintenance passes: poison a line of the pool or scrub a way
      if (maint_valid && maint_taken) maint_valid = 1'b0;
      if (!maint_valid && $urandom_range(40) == 0) begin
        line_addr_t addr;
        addr = line_at(rand_set_pool[$urandom_range(RAND_SETS-1)], $urandom_range(RAND_TAGS - 1));
        maint = '0;
        maint.kind = ($urandom_range(1) == 0) ? MAINT_POISON : MAINT_SCRUB;
        maint.set = SLC_SET_W_MAX'(slc_set_of(addr));
        maint.way = way_t'($urandom_range(WAYS - 1));
        maint.addr = addr;
        maint.bad = 8'($urandom);
        maint_valid = 1'b1;
      end
    end
  end

  always @(posedge clk) maint_taken <= maint_valid && maint_ready;

  always @(posedge clk) begin
    if (random_on && vpass_valid && vpass_ready) vb_pass_wanted[vpass.vb] = 1'b0;
    if (random_on && vb_done_valid) vb_free_q.push_back(int'(vb_done_idx));
    if (random_on && vb_alloc_valid) begin
      vb_timer[vb_alloc_idx] = 0;
      vb_line[vb_alloc_idx]  = db_take_valid[1] ? db_take_line[1] : db_take_line[0];
    end
  end

  task automatic test_random();
    int waited;
    int busy;
    $display("tb_tagpipe: random traffic, %0d cycles", RAND_CYCLES);
    refill_resources();
    clear_logs();
    for (int s = 0; s < RAND_SETS; s++) begin
      for (int w = 0; w < WAYS; w++) sf_mem[rand_set_pool[s]][w] = '0;
      lock_tab[rand_set_pool[s]] = '0;
    end

    // One set of the pool is degraded, so its flows broadcast
    degraded_set[rand_set_pool[RAND_SETS-1]] = 1'b1;
    foreach (rent[e]) begin
      rent[e].state = ENT_FREE;
      rent[e].lock_valid = 1'b0;
      rent[e].slc_lock_valid = 1'b0;
    end
    for (int s = 0; s < RAND_SETS; s++) begin
      slc_mem[slc_set_of(line_at(rand_set_pool[s], 0))] = '0;
      slc_lock_tab[slc_set_of(line_at(rand_set_pool[s], 0))] = '0;
    end
    foreach (slc_expected[t]) slc_expected[t] = 0;
    foreach (slc_seen[t]) slc_seen[t] = 0;
    slc_victim_cmds = 0;
    slc_reads = 0;
    slc_victim_writes = 0;
    slc_maint_passes = 0;
    slc_wb_last = 1'b0;
    slc_group(ALLOC_ALL, 16'h00ff);
    cfg.policy[1]   = ALLOC_VICTIM;
    cfg.way_mask[1] = 16'h0f0f;
    for (int r = 0; r < NUM_RNF; r += 3) cfg.group_of[r] = 2'd1;
    for (int v = 0; v < VB_ENTRIES; v++) begin
      vb_live[v] = 1'b0;
      vb_timer[v] = -1;
      vb_pass_wanted[v] = 1'b0;
    end
    for (int l = 12; l < DB_LINES; l++) db_busy[l] = 1'b1;
    foreach (snoops_expected[t]) snoops_expected[t] = 0;
    foreach (snoops_seen[t]) snoops_seen[t] = 0;
    foreach (recent_valid[i]) recent_valid[i] = 1'b0;
    mem_last_valid = 1'b0;
    rand_outcomes = 0;
    rand_retired = 0;
    random_new = 1'b1;
    random_on = 1'b1;
    for (int c = 0; c < RAND_CYCLES; c++) begin
      @(negedge clk);
      if (c % 1000 == 999) begin
        $display("tb_tagpipe: cycle %0d, %0d outcomes, %0d retired", c + 1, rand_outcomes,
                 rand_retired);
      end
    end

    // Drain: no new requests, every resource back
    random_new = 1'b0;
    waited = 0;
    do begin
      @(negedge clk);
      resv = '0;
      busy = 0;
      foreach (rent[e]) if (rent[e].state != ENT_FREE) busy++;
      waited++;
    end while (busy != 0 && waited < 2000);
    expect_true(busy == 0, $sformatf("%0d entries still busy after the drain", busy));
    if (busy != 0) begin
      foreach (rent[e]) begin
        if (rent[e].state != ENT_FREE) begin
          $display("tb_tagpipe: entry %0d %s %s %s line %0d/%0d lacked %b", e + 1,
                   rent[e].state.name(), rent[e].pass.kind.name(), rent[e].pass.opcode.name(),
                   rent[e].pass.has_line, rent[e].pass.line, rent[e].pass.lacked);
        end
      end
      $display("tb_tagpipe: lines free %0d, victims %b, read slots %0d, write slots %0d",
               db_free_count, vb_valid, rd_slots, wr_slots);
      for (int l = 0; l < 12; l++) begin
        if (db_busy[l])
          $display(
              "tb_tagpipe: line %0d held by owner %0d since %0d", l, line_owner[l], line_since[l]
          );
      end
    end
    repeat (20) @(negedge clk);
    random_on   = 1'b0;
    snp_ready   = 1'b1;
    pres_valid  = 1'b0;
    preq_valid  = 1'b0;
    vpass_valid = 1'b0;
    repeat (20) @(negedge clk);
    foreach (snoops_expected[t]) begin
      expect_true(snoops_expected[t] == snoops_seen[t], $sformatf(
                  "entry %0d: %0d snoops expected, %0d sent", t, snoops_expected[t], snoops_seen[t]
                  ));
    end
    maint_valid = 1'b0;
    slc_dcmd_ready = 1'b1;
    repeat (20) @(negedge clk);
    foreach (slc_expected[t]) begin
      expect_true(slc_expected[t] == slc_seen[t], $sformatf(
                  "entry %0d: %0d SLC commands expected, %0d sent", t, slc_expected[t], slc_seen[t]
                  ));
    end
    expect_true(slc_victim_cmds == slc_victim_writes, $sformatf(
                "%0d VICTIM commands, %0d memory writes waiting for them",
                slc_victim_cmds,
                slc_victim_writes
                ));

    // No line is held twice in an SLC set
    for (int s = 0; s < RAND_SETS; s++) begin
      int set;
      set = slc_set_of(line_at(rand_set_pool[s], 0));
      for (int w = 0; w < WAYS; w++) begin
        for (int x = w + 1; x < WAYS; x++) begin
          expect_true(
              !(slc_mem[set][w].valid && slc_mem[set][x].valid &&
                        slc_mem[set][w].tag == slc_mem[set][x].tag),
              $sformatf("SLC set %0d holds a line in ways %0d and %0d", set, w, x));
        end
      end
    end
    slc_group(ALLOC_ALL, '0);
    cfg.policy[1] = ALLOC_ALL;
    cfg.way_mask[1] = '0;
    cfg.group_of = '0;
    degraded_set[rand_set_pool[RAND_SETS-1]] = 1'b0;
    $display("tb_tagpipe: random traffic done, %0d outcomes, %0d retired", rand_outcomes,
             rand_retired);
    $display("tb_tagpipe: %0d SLC reads, %0d SLC victims written back, %0d maintenance passes",
             slc_reads, slc_victim_writes, slc_maint_passes);
    expect_true(slc_reads > 0 && slc_victim_writes > 0 && slc_maint_passes > 0,
                "random traffic hit the SLC, wrote back victims and ran maintenance passes");
    expect_true(rand_retired > 200, "random traffic made progress");
  endtask

  // Sequence

  initial begin
    int walk_cycles;
    checks = 0;
    errors = 0;
    cycle = 0;
    cfg = '0;
    rst_n = 1'b0;
    pres_valid = 1'b0;
    preq_valid = 1'b0;
    vpass_valid = 1'b0;
    pres = '0;
    preq = '0;
    vpass = '0;
    contain_valid = 1'b0;
    contain_addr = '0;
    maint_valid = 1'b0;
    maint = '0;
    fence_clear = 1'b0;
    slc_dcmd_ready = 1'b1;
    alu_cmd_ready = 1'b1;
    operand_takes = 0;
    slc_init_rows = 0;
    for (int s = 0; s < SLC_SETS; s++) begin
      slc_mem[s] = {WAYS{SLC_TAG_ENTRY_W'(32'hdead_beef)}};
      slc_inj_single[s] = '0;
      slc_inj_double[s] = '0;
      slc_lock_tab[s] = '0;
    end
    snp_ready = 1'b1;
    resv = '0;
    random_on = 1'b0;
    random_new = 1'b0;
    seed_tree = '0;
    sf_init_rows = 0;
    sfp_init_writes = 0;
    ce_plru = 0;
    degrade_count = 0;
    for (int s = 0; s < SF_SETS; s++) begin
      sf_mem[s] = {WAYS{SF_ENTRY_W'(32'hdead_beef)}};
      degraded_set[s] = 1'b0;
      inj_single[s] = '0;
      inj_double[s] = '0;
      sfp_mem[s] = '1;
      sfp_flip[s] = '0;
      lock_tab[s] = '0;
    end
    for (int v = 0; v < VB_ENTRIES; v++) vb_live[v] = 1'b0;
    vb_absorbed = '0;
    refill_resources();

    // Initialization walk
    $display("tb_tagpipe: initialization walk");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    preq_valid = 1'b1;
    preq = mk_pass(PASS_REQUEST, 0, REQ_READ_ONCE, line_at(5, 1), 0, 0);
    walk_cycles = 0;
    while (!init_done && walk_cycles < 2 * SF_SETS) begin
      @(negedge clk);
      walk_cycles++;
      expect_true(init_done || !preq_ready, "no pass during the walk");
    end
    while (accept_q.size() == 0) @(negedge clk);
    preq_valid = 1'b0;
    expect_true(init_done, "walk ends");
    expect_true(sf_init_rows == SF_SETS / TAG_BANKS, "every SF row index written once");
    expect_true(sfp_init_writes == SF_SETS, "every SF pLRU entry written");
    expect_true(slc_init_rows == SLC_SETS / TAG_BANKS, "every SLC tag row index written once");
    begin
      int bad;
      bad = 0;
      for (int s = 0; s < SF_SETS; s++) begin
        if (sf_mem[s] != '0 || sfp_mem[s] != '0) bad++;
      end
      expect_true(bad == 0, $sformatf("%0d sets left uninitialized", bad));
    end
    repeat (10) @(negedge clk);
    clear_logs();

    // Decision table
    build_cases();
    build_blind_cases();
    $display("tb_tagpipe: %0d decision cases", cases.size());
    foreach (cases[i]) begin
      $display("tb_tagpipe: case %0d, %s", i, cases[i].name);
      run_case(i, cases[i]);
    end

    test_same_set();
    test_bank_port();
    test_way_locks();
    test_vb_compare();
    test_replay();
    test_vb_held();
    test_victim_write_slot();
    test_maint_no_claim();
    test_arbitration();
    test_errors();
    test_snoop_queue();
    test_slc_hits();
    test_slc_fills();
    test_slc_writes();
    test_slc_maint();
    test_slc_fences();
    test_partial_victim();
    test_contain();
    test_dct();
    test_dmt_dwt();
    test_exclusive();
    test_atomic();
    test_stash();
    test_partial();
    test_random();

    repeat (10) @(negedge clk);
    expect_true(idle, "pipe idle at the end");
    $display("tb_tagpipe: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_tagpipe: failed");
    $display("tb_tagpipe: passed");
    $finish;
  end

  // Watchdog
  initial begin
    #2_000_000;
    $fatal(1, "tb_tagpipe: timeout");
  end

endmodule
