// Data-buffer inbound write pipeline

module ehn_databuf_wr
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Inbound DAT, always consumed
    input logic i_dat_valid,
    input dat_flit_t i_dat,

    // Owner lookup in the pool
    output owner_t o_look_owner,
    input logic i_look_has,
    input db_line_t i_look_line,
    input logic i_look_operand_has,
    input db_line_t i_look_operand_line,

    // Lines taken this cycle
    input logic [1:0] i_take_valid,
    input db_line_t [1:0] i_take_line,
    input owner_t [1:0] i_take_owner,

    // Lines freed or handed off this cycle, one bit per line
    input logic [DB_LINES-1:0] i_release,

    // Beats written whole by the SLC
    input logic [1:0] i_slc_wr_valid,
    input db_line_t i_slc_wr_line,

    // Beat written whole by the atomic compute
    input logic i_alu_wr_valid,
    input logic i_alu_wr_beat,
    input db_line_t i_alu_wr_line,

    // Line state for sends
    output logic [DB_LINES-1:0][1:0] o_beat_any,
    output logic [DB_LINES-1:0][1:0] o_line_err,
    output logic [DB_LINES-1:0][1:0] o_beat_derr,
    output logic [DB_LINES-1:0] o_line_own,

    // RAM read for merges, which outranks sends
    output logic o_rd_valid,
    output logic o_rd_beat,
    output db_line_t o_rd_line,
    input logic [1:0][DB_ROW_W-1:0] i_ram_rdata,

    // RAM write
    output logic o_wr_valid,
    output logic o_wr_beat,
    output logic [1:0] o_wr_next,
    output db_line_t o_wr_line,
    output logic [DATA_W-1:0] o_wr_data,
    output db_meta_t o_wr_meta,
    output owner_t o_wr_owner,

    // Data events
    output logic o_evt_valid,
    output db_evt_t o_evt,

    // Snoop data judged by the snoop engine before it is written
    output db_evt_t o_chk,
    input logic i_chk_legal,

    // Errors
    output logic o_route_err_valid,
    output err_rpt_t o_route_err,
    output logic o_merge_err_valid,
    output err_rpt_t o_merge_err,
    output logic o_ce,

    output logic o_idle
);

  localparam int GRAN_BYTES = GRAN_W / 8;
  localparam logic [TXN_ID_W-1:0] OWNER_LIMIT = TXN_ID_W'(OWNERS);
  localparam logic [1:0] KIND_MERGE = 2'd2;
  localparam logic [1:0] KIND_ROUTE = 2'd3;

  typedef logic [GRANS_PER_BEAT-1:0] gran_mask_t;
  typedef logic [BE_W-1:0] be_t;
  typedef logic [DATA_W-1:0] beat_data_t;

  // Stage A register
  typedef struct packed {
    logic route;
    logic has;
    logic operand;
    owner_t owner;
    db_line_t line;
    logic beat;
    dat_op_e opcode;
    resp_t resp;
    resp_err_e resp_err;
    node_id_t src_id;
    txn_id_t txn_id;
    gran_mask_t poison;
    be_t be;
    beat_data_t data;
  } stage_a_t;

  // Stage B register
  typedef struct packed {
    logic keep;
    logic write;
    logic rmw;
    logic read;
    logic is_wr;
    owner_t owner;
    db_line_t line;
    logic beat;
    dat_op_e opcode;
    resp_t resp;
    resp_err_e resp_err;
    node_id_t src_id;
    logic last;
    gran_mask_t poison;
    be_t mask;
    beat_data_t data;
  } stage_b_t;

  // Stage C register, with the checked old row
  typedef struct packed {
    logic write;
    logic rmw;
    logic read;
    logic keep;
    logic is_wr;
    logic hit_last;
    logic hit_older;
    logic from_ram;
    owner_t owner;
    db_line_t line;
    logic beat;
    dat_op_e opcode;
    resp_t resp;
    resp_err_e resp_err;
    node_id_t src_id;
    logic last;
    gran_mask_t poison;
    be_t mask;
    beat_data_t data;
    logic old_meta_bad;
    gran_mask_t old_bad;
    logic old_single;
    logic [7:0] old_syndrome;
    gran_mask_t old_poison;
    be_t old_be;
    beat_data_t old_data;
  } stage_c_t;

  // Row written to the RAM
  typedef struct packed {
    db_line_t line;
    logic beat;
    gran_mask_t poison;
    be_t be;
    beat_data_t data;
  } row_t;

  logic a_valid_r;
  stage_a_t a_r;
  stage_a_t a_nxt;
  logic b_valid_r;
  stage_b_t b_r;
  stage_b_t b_nxt;
  logic c_valid_r;
  stage_c_t c_r;
  stage_c_t c_nxt;
  logic w_valid_r;
  row_t w_r;
  logic w2_valid_r;
  gran_mask_t w2_poison_r;
  be_t w2_be_r;
  beat_data_t w2_data_r;

  logic [DB_LINES-1:0][1:0] any_r;
  logic [DB_LINES-1:0][1:0] all_r;
  logic [DB_LINES-1:0][1:0] err_r;
  // Beats that arrived with DERR and no poison bits, and lines where a DERR
  // beat did carry poison bits. A sender that marks its bad granules may send
  // DERR on a clean beat of the same line, so such a beat is taken as clean.
  logic [DB_LINES-1:0][1:0] derr_bare_r;
  logic [DB_LINES-1:0] derr_marked_r;
  // Lines holding SLC data or snoop data that came poisoned or with DERR. The
  // poison policy governs their errors, where memory data passes as it came.
  logic [DB_LINES-1:0] own_r;
  // Beat parity per owner of write data and of memory data, so that the two
  // may interleave for one owner. Each has one sender per owner, so every
  // routed beat counts, also one that is written into no line. Snoop data is
  // not paired here, because beats of several senders interleave and some are
  // refused. The snoop engine pairs them per sender.
  localparam int CLASS_WRITE = 0;
  localparam int CLASS_MEMORY = 1;
  localparam int MSG_CLASSES = 2;

  logic [OWNERS-1:0][MSG_CLASSES-1:0] beat_odd_r;
  logic [MSG_CLASSES-1:0] a_beat_odd;

  // Read an owner's beat parity by compare, so that no owner code past the
  // last entry indexes the array
  always_comb begin
    a_beat_odd = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (a_r.owner == OWNER_W'(o)) begin
        a_beat_odd = beat_odd_r[o];
      end
    end
  end

  // Route by TxnID and find the owner's line (stage A). Write data to an owner
  // with an operand line goes there.
  logic look_operand;

  assign o_look_owner = (i_dat.txn_id < OWNER_LIMIT) ? OWNER_W'(i_dat.txn_id) : '0;
  assign look_operand = i_look_operand_has && (i_dat.opcode == DAT_NON_COPY_BACK_WR_DATA);

  // Routing and link fields of the flit are not needed past this point
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_dat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_dat = ^{i_dat.qos, i_dat.tgt_id, i_dat.home_nid, i_dat.dbid};

  always_comb begin
    a_nxt.route = (i_dat.txn_id < OWNER_LIMIT);
    a_nxt.has = i_look_has || look_operand;
    a_nxt.operand = look_operand;
    a_nxt.owner = o_look_owner;
    a_nxt.line = look_operand ? i_look_operand_line : i_look_line;
    a_nxt.beat = i_dat.data_id;
    a_nxt.opcode = i_dat.opcode;
    a_nxt.resp = i_dat.resp;
    a_nxt.resp_err = i_dat.resp_err;
    a_nxt.src_id = i_dat.src_id;
    a_nxt.txn_id = i_dat.txn_id;
    a_nxt.poison = i_dat.poison;
    a_nxt.be = i_dat.be;
    a_nxt.data = i_dat.data;
  end

  // Copies of the beat's line and beat for the line-state lookups of stage A,
  // which read them in every line, kept apart from a_r
  (* keep *) db_line_t a_look_line_r;
  (* keep *) logic a_look_beat_r;

  always_ff @(posedge i_clk) begin
    a_look_line_r <= a_nxt.line;
    a_look_beat_r <= a_nxt.beat;
  end

  // Drop a beat at any stage before its write once its line has been let go
  // of. The owner link is cleared a cycle after the release, and a line may be
  // taken again two cycles after it, so without this a beat looked up just
  // before the release would be written into the next holder of the line.
  logic [DB_LINES-1:0] release_r;
  logic a_lost;
  logic b_lost;
  logic c_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= '0;
    end else begin
      release_r <= i_release;
    end
  end

  assign a_lost = release_r[a_look_line_r];
  assign b_lost = release_r[b_r.line];
  assign c_lost = release_r[c_r.line];

  // Skip the RAM read when stage D will take the old row from a write register.
  // The read would be thrown away, and an error found in it would go uncounted.
  logic bypass_soon;

  assign bypass_soon = (b_valid_r && b_r.write && (b_r.line == a_r.line) && (b_r.beat == a_r.beat)) ||
      (c_valid_r && c_r.write && (c_r.line == a_r.line) && (c_r.beat == a_r.beat));

  // Choose a direct write, a merge or no write (stage B). The merge read does
  // not wait for the snoop engine's check of snoop data, which comes late. A
  // beat that the check refuses reads its row for nothing, and the row is
  // still checked for a single-bit error.
  logic b_is_wr;
  logic b_is_ptl;
  logic b_snoop_data;
  be_t  b_mask;
  logic b_old_any;
  logic b_old_all;
  logic b_keep;
  logic b_noop;
  logic b_keep_read;
  logic b_noop_read;
  logic b_is_mem;
  logic b_class;

  always_comb begin
    b_is_wr = a_r.opcode inside {DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA};
    b_is_mem = (a_r.opcode == DAT_COMP_DATA);
    b_is_ptl = (a_r.opcode == DAT_SNP_RESP_DATA_PTL);
    b_snoop_data = a_r.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL,
                                      DAT_SNP_RESP_DATA_FWDED};
    b_mask = (b_is_wr || b_is_ptl) ? a_r.be : '1;
    b_old_any = any_r[a_look_line_r][a_look_beat_r];
    b_old_all = all_r[a_look_line_r][a_look_beat_r];
    b_keep_read = a_r.route && a_r.has && !a_lost;
    b_noop_read = !b_keep_read || (b_mask == '0) || (!b_is_wr && b_old_all);
    b_keep = b_keep_read && (!b_snoop_data || i_chk_legal);
    b_noop = !b_keep || (b_mask == '0) || (!b_is_wr && b_old_all);
    b_class = b_is_wr ? 1'(CLASS_WRITE) : 1'(CLASS_MEMORY);

    b_nxt.keep = b_keep;
    b_nxt.write = !b_noop;
    b_nxt.rmw = !b_noop && b_old_any && !(b_is_wr && (b_mask == '1));
    b_nxt.read = a_valid_r && !b_noop_read && b_old_any && !(b_is_wr && (b_mask == '1)) &&
        !bypass_soon;
    b_nxt.is_wr = b_is_wr;
    b_nxt.owner = a_r.owner;
    b_nxt.line = a_r.line;
    b_nxt.beat = a_r.beat;
    b_nxt.opcode = a_r.opcode;
    b_nxt.resp = a_r.resp;
    b_nxt.src_id = a_r.src_id;
    b_nxt.resp_err = a_r.resp_err;
    b_nxt.last = a_r.operand || ((b_is_wr || b_is_mem) && a_beat_odd[b_class]);
    b_nxt.poison = a_r.poison;
    b_nxt.mask = b_mask;
    b_nxt.data = a_r.data;
  end

  always_comb begin
    o_chk = '0;
    o_chk.owner = a_r.owner;
    o_chk.opcode = a_r.opcode;
    o_chk.resp = a_r.resp;
    o_chk.resp_err = a_r.resp_err;
    o_chk.data_id = a_r.beat;
    o_chk.src_id = a_r.src_id;
  end

  assign o_rd_valid = b_nxt.read;
  assign o_rd_beat = a_r.beat;
  assign o_rd_line = a_r.line;

  // Report a beat that names no owner
  assign o_route_err_valid = a_valid_r && !a_r.route;

  always_comb begin
    o_route_err = '0;
    o_route_err.sev = ERR_SEV_UNCORR;
    o_route_err.info[31:30] = KIND_ROUTE;
    o_route_err.info[15:8] = a_r.txn_id;
  end

  // Track bytes present, worst inbound error and beat parity
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_r <= '0;
      all_r <= '0;
      err_r <= '0;
      derr_bare_r <= '0;
      derr_marked_r <= '0;
      own_r <= '0;
      beat_odd_r <= '0;
    end else begin
      if (a_valid_r && b_keep) begin
        if (!b_noop) begin
          any_r[a_r.line][a_r.beat] <= 1'b1;
        end
        if (!b_noop && (a_r.resp_err == RESP_ERR_DERR) && (a_r.poison == '0)) begin
          derr_bare_r[a_r.line][a_r.beat] <= 1'b1;
        end
        if (!b_noop && (a_r.resp_err == RESP_ERR_DERR) && (a_r.poison != '0)) begin
          derr_marked_r[a_r.line] <= 1'b1;
        end
        if (!b_noop && (b_mask == '1)) begin
          all_r[a_r.line][a_r.beat] <= 1'b1;
        end
        if (!b_noop && b_snoop_data &&
            ((a_r.resp_err == RESP_ERR_DERR) || (a_r.poison != '0))) begin
          own_r[a_r.line] <= 1'b1;
        end
        if (!b_noop && a_r.resp_err[1] && (a_r.resp_err > err_r[a_r.line])) begin
          err_r[a_r.line] <= a_r.resp_err;
        end
      end
      for (int o = 0; o < OWNERS; o++) begin
        if (a_valid_r && a_r.route && !a_r.operand && (b_is_wr || b_is_mem) &&
            a_r.owner == OWNER_W'(o)) begin
          beat_odd_r[o][b_class] <= !a_beat_odd[b_class];
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (i_slc_wr_valid[b]) begin
          any_r[i_slc_wr_line][b] <= 1'b1;
          all_r[i_slc_wr_line][b] <= 1'b1;
          derr_bare_r[i_slc_wr_line][b] <= 1'b0;
          own_r[i_slc_wr_line] <= 1'b1;
        end
      end
      if (i_alu_wr_valid) begin
        any_r[i_alu_wr_line][i_alu_wr_beat] <= 1'b1;
        all_r[i_alu_wr_line][i_alu_wr_beat] <= 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (i_take_valid[k]) begin
          any_r[i_take_line[k]] <= '0;
          all_r[i_take_line[k]] <= '0;
          err_r[i_take_line[k]] <= '0;
          derr_bare_r[i_take_line[k]] <= '0;
          derr_marked_r[i_take_line[k]] <= 1'b0;
          own_r[i_take_line[k]] <= 1'b0;
          for (int o = 0; o < OWNERS; o++) begin
            if (i_take_owner[k] == OWNER_W'(o)) begin
              beat_odd_r[o] <= '0;
            end
          end
        end
      end
    end
  end

  assign o_beat_any = any_r;
  assign o_line_err = err_r;
  assign o_line_own = own_r;
  always_comb begin
    for (int l = 0; l < DB_LINES; l++) begin
      o_beat_derr[l] = derr_marked_r[l] ? 2'b00 : derr_bare_r[l];
    end
  end

  // Check the old row (stage C)
  logic [DB_ROW_W-1:0] rd_row;
  beat_data_t dec_data;
  gran_mask_t dec_single;
  gran_mask_t dec_double;
  logic [GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] dec_syndrome;
  db_meta_t dec_meta;
  logic dec_meta_single;
  logic dec_meta_double;
  logic [DB_META_CHK_W-1:0] dec_meta_syndrome;

  assign rd_row = i_ram_rdata[b_r.beat];

  ehn_databuf_row_dec u_dec (
      .i_row          (rd_row),
      .o_syndrome     (dec_syndrome),
      .o_meta_syndrome(dec_meta_syndrome),
      .i_fix_row      (rd_row),
      .i_syndrome     (dec_syndrome),
      .i_meta_syndrome(dec_meta_syndrome),
      .o_data         (dec_data),
      .o_single       (dec_single),
      .o_double       (dec_double),
      .o_meta         (dec_meta),
      .o_meta_single  (dec_meta_single),
      .o_meta_double  (dec_meta_double)
  );

  // Find where stage D will take the old row from. The RAM misses the two
  // writes ahead of this beat, so those come from the write registers.
  logic hit_last;
  logic hit_older;
  logic from_ram;
  logic [7:0] merge_syndrome;

  assign hit_last  = c_valid_r && c_r.write && (c_r.line == b_r.line) && (c_r.beat == b_r.beat);
  assign hit_older = w_valid_r && (w_r.line == b_r.line) && (w_r.beat == b_r.beat);
  assign from_ram  = b_r.rmw && !hit_last && !hit_older;

  always_comb begin
    c_nxt.write = b_r.write && !b_lost;
    c_nxt.rmw = b_r.rmw;
    c_nxt.read = b_r.read;
    c_nxt.keep = b_r.keep && !b_lost;
    c_nxt.is_wr = b_r.is_wr;
    c_nxt.hit_last = hit_last;
    c_nxt.hit_older = hit_older;
    c_nxt.from_ram = from_ram;
    c_nxt.owner = b_r.owner;
    c_nxt.line = b_r.line;
    c_nxt.beat = b_r.beat;
    c_nxt.opcode = b_r.opcode;
    c_nxt.resp = b_r.resp;
    c_nxt.src_id = b_r.src_id;
    c_nxt.resp_err = b_r.resp_err;
    c_nxt.last = b_r.last;
    c_nxt.poison = b_r.poison;
    c_nxt.mask = b_r.mask;
    c_nxt.data = b_r.data;
    c_nxt.old_meta_bad = dec_meta_double;
    c_nxt.old_bad = dec_double;
    c_nxt.old_single = (dec_single != '0) || dec_meta_single;
    c_nxt.old_syndrome = merge_syndrome;
    c_nxt.old_poison = dec_meta.poison;
    c_nxt.old_be = dec_meta.be;
    c_nxt.old_data = dec_data;
  end

  // Pick the syndrome to report. The report itself is made a cycle later,
  // from the stage C register, to keep it off the RAM read path.
  always_comb begin
    merge_syndrome = 8'(dec_meta_syndrome);
    for (int g = GRANS_PER_BEAT - 1; g >= 0; g--) begin
      if (dec_double[g]) begin
        merge_syndrome = 8'(dec_syndrome[g]);
      end
    end
  end

  // Report errors found in the old row
  gran_mask_t old_row_bad;

  assign old_row_bad = c_r.old_bad | {GRANS_PER_BEAT{c_r.old_meta_bad}};
  assign o_merge_err_valid = c_valid_r && c_r.from_ram && (old_row_bad != '0);

  always_comb begin
    o_merge_err = '0;
    o_merge_err.sev = ERR_SEV_UNCORR;
    o_merge_err.info[31:30] = KIND_MERGE;
    o_merge_err.info[29:24] = c_r.line;
    o_merge_err.info[23:16] = c_r.beat ? {old_row_bad, 4'b0} : {4'b0, old_row_bad};
    o_merge_err.info[15:8] = 8'(c_r.owner);
    o_merge_err.info[7:0] = c_r.old_syndrome;
  end

  assign o_ce = c_valid_r && c_r.read && c_r.old_single;

  // Take the newest copy of the old row (stage D)
  beat_data_t old_data;
  be_t old_be;
  gran_mask_t old_poison;
  gran_mask_t old_bad;

  always_comb begin
    old_data = '0;
    old_be = '0;
    old_poison = '0;
    old_bad = '0;
    if (c_r.rmw) begin
      if (c_r.hit_last) begin
        old_data = w_r.data;
        old_be = w_r.be;
        old_poison = w_r.poison;
      end else if (c_r.hit_older) begin
        old_data = w2_data_r;
        old_be = w2_be_r;
        old_poison = w2_poison_r;
      end else if (c_r.old_meta_bad) begin
        old_data = c_r.old_data;
        old_be = '1;
        old_poison = '1;
        old_bad = c_r.old_bad;
      end else begin
        old_data = c_r.old_data;
        old_be = c_r.old_be;
        old_poison = c_r.old_poison;
        old_bad = c_r.old_bad;
      end
    end
  end

  // Merge bytes and poison
  be_t  take_new;
  be_t  kept_old;
  row_t merged;

  always_comb begin
    take_new = c_r.is_wr ? c_r.mask : (c_r.mask & ~old_be);
    kept_old = old_be & ~take_new;
    merged.line = c_r.line;
    merged.beat = c_r.beat;
    merged.be = old_be | c_r.mask;
    for (int g = 0; g < GRANS_PER_BEAT; g++) begin
      if (c_r.is_wr && (c_r.mask[g*GRAN_BYTES+:GRAN_BYTES] == '1)) begin
        merged.poison[g] = c_r.poison[g];
      end else begin
        merged.poison[g] = old_poison[g] ||
            (c_r.poison[g] && (take_new[g*GRAN_BYTES+:GRAN_BYTES] != '0)) ||
            (old_bad[g] && (kept_old[g*GRAN_BYTES+:GRAN_BYTES] != '0));
      end
    end
    for (int i = 0; i < BE_W; i++) begin
      merged.data[i*8+:8] = take_new[i] ? c_r.data[i*8+:8] : old_data[i*8+:8];
    end
  end

  // Write the row, and tell a cycle ahead which bank stage C may write, so that
  // the SLC's line writes can be granted from registers
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      o_wr_next[b] = b_valid_r && c_nxt.write && (c_nxt.beat == b[0]);
    end
  end

  assign o_wr_valid  = c_valid_r && c_r.write && !c_lost;
  assign o_wr_beat   = c_r.beat;
  assign o_wr_line   = c_r.line;
  assign o_wr_data   = merged.data;
  assign o_wr_meta   = {merged.poison, merged.be};
  assign o_wr_owner  = c_r.owner;

  // Raise the event in the cycle of the write
  assign o_evt_valid = c_valid_r;

  always_comb begin
    o_evt.owner = c_r.owner;
    o_evt.opcode = c_r.opcode;
    o_evt.resp = c_r.resp;
    o_evt.resp_err = c_r.resp_err;
    o_evt.data_id = c_r.beat;
    o_evt.last = c_r.last;
    o_evt.sunk = !c_r.keep || c_lost;
    o_evt.src_id = c_r.src_id;
  end

  // Pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r  <= 1'b0;
      b_valid_r  <= 1'b0;
      c_valid_r  <= 1'b0;
      w_valid_r  <= 1'b0;
      w2_valid_r <= 1'b0;
    end else begin
      a_valid_r  <= i_dat_valid;
      b_valid_r  <= a_valid_r && a_r.route;
      c_valid_r  <= b_valid_r;
      w_valid_r  <= o_wr_valid;
      w2_valid_r <= w_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_r <= a_nxt;
    b_r <= b_nxt;
    c_r <= c_nxt;
    w_r <= merged;
    w2_poison_r <= w_r.poison;
    w2_be_r <= w_r.be;
    w2_data_r <= w_r.data;
  end

  assign o_idle = !a_valid_r && !b_valid_r && !c_valid_r;

  // Assertions
  a_look_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   a_valid_r |-> a_look_line_r == a_r.line && a_look_beat_r == a_r.beat)
  else $error("stage A lookup copies differ from the beat");

  a_merge_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r && c_r.from_ram |-> c_r.read)
  else $error("merge took an old row that was not read");

  a_wr_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> ($past(
      o_wr_next
  ) & (2'b01 << o_wr_beat)) != '0)
  else $error("inbound write in a bank not announced a cycle ahead");

  a_take_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take_valid[0] && a_valid_r && a_r.route && a_r.has |-> i_take_line[0] != a_r.line);

  // A read is merged, unless the snoop engine's check refused the beat
  a_read_before_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_valid |=> b_valid_r && (b_r.rmw || !b_r.keep));

  // Snoop data is never paired here
  a_snoop_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_valid &&
                   (o_evt.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL,
                                         DAT_SNP_RESP_DATA_FWDED}) |-> !o_evt.last);

  a_read_when_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_valid_r && b_nxt.rmw |=> $past(
      o_rd_valid
  ) == from_ram);

  a_event_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |=> c_valid_r);

  a_bypass_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   c_valid_r && c_r.rmw && c_r.hit_older && !c_r.hit_last |-> w2_valid_r);

  // A beat whose line was let go of after its lookup is never written
  a_lost_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r && (c_lost || $past(
      b_lost
  ) || $past(
      a_lost, 2
  )) |-> !o_wr_valid);

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_dat_valid));

endmodule
