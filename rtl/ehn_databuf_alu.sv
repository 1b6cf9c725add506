// Data-buffer atomic compute

module ehn_databuf_alu
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Commands from the tag pipe
    input logic i_cmd_valid,
    input alu_cmd_t i_cmd,
    output logic o_cmd_ready,

    // Near-data ALU
    output logic o_alu_valid,
    output alu_req_t o_alu,
    input logic i_alu_valid,
    input alu_rsp_t i_alu,

    // RAM read, after inbound merges. A beat that holds no data takes the port
    // but is not read.
    input logic [DB_LINES-1:0][1:0] i_beat_any,
    input logic [DB_LINES-1:0][1:0] i_beat_derr,
    input logic i_rd_busy,
    output logic o_rd_valid,
    output logic o_rd_enable,
    output logic o_rd_beat,
    output db_line_t o_rd_line,
    input logic [1:0][DB_ROW_W-1:0] i_ram_rdata,

    // RAM write, after inbound and SLC writes
    input logic [1:0] i_wr_busy,
    output logic o_wr_valid,
    output logic o_wr_beat,
    output db_line_t o_wr_line,
    output logic [DATA_W-1:0] o_wr_data,
    output db_meta_t o_wr_meta,

    // Compute finished, both rows written
    output logic o_done_valid,
    output alu_done_t o_done,

    // Errors
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic o_ce,

    output logic o_idle
);

  localparam int CMD_DEPTH = 2;
  localparam int CMD_W = $bits(alu_cmd_t);
  localparam logic [1:0] KIND_MERGE = 2'd2;

  typedef logic [GRANS_PER_BEAT-1:0] gran_mask_t;
  typedef logic [BE_W-1:0] be_t;
  typedef logic [DATA_W-1:0] beat_data_t;

  typedef enum logic [2:0] {
    ST_IDLE          = 3'd0,
    ST_READ_LINE     = 3'd1,
    ST_READ_OPERAND  = 3'd2,
    ST_WAIT_ROW      = 3'd3,
    ST_COMPUTE       = 3'd4,
    ST_WRITE_LINE    = 3'd5,
    ST_WRITE_OPERAND = 3'd6,
    ST_DONE          = 3'd7
  } state_e;

  // Checked beat of one line
  typedef struct packed {
    gran_mask_t poison;
    be_t be;
    beat_data_t data;
  } row_t;

  // Queue the commands
  logic queue_valid;
  logic [CMD_W-1:0] queue_data;
  logic queue_pop;
  logic [$clog2(CMD_DEPTH + 1)-1:0] queue_count;

  ehn_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_cmd_valid && o_cmd_ready),
      .o_push_ready(o_cmd_ready),
      .i_push_data (i_cmd),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_data),
      .o_count     (queue_count)
  );

  state_e state_r;
  state_e state_nxt;
  alu_cmd_t cmd_r;
  logic beat;

  assign queue_pop = (state_r == ST_IDLE) && queue_valid;
  assign beat = cmd_r.offset[5];

  always_ff @(posedge i_clk) begin
    if (queue_pop && queue_valid) begin
      cmd_r <= alu_cmd_t'(queue_data);
    end
  end

  // Read the beat of the line, then of the operand line
  logic rd_fire;

  assign o_rd_valid = ((state_r == ST_READ_LINE) || (state_r == ST_READ_OPERAND)) && !i_rd_busy;
  assign o_rd_beat = beat;
  assign o_rd_line = (state_r == ST_READ_OPERAND) ? cmd_r.operand_line : cmd_r.line;
  assign rd_fire = o_rd_valid;
  assign o_rd_enable = o_rd_valid && i_beat_any[o_rd_line][beat];

  // Check the row read in the cycle before
  logic got_valid_r;
  logic got_operand_r;
  logic got_present_r;
  logic got_derr_r;
  logic [DB_ROW_W-1:0] got_row;
  beat_data_t dec_data;
  gran_mask_t dec_single;
  gran_mask_t dec_double;
  logic [GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] dec_syndrome;
  db_meta_t dec_meta;
  logic dec_meta_single;
  logic dec_meta_double;
  logic [DB_META_CHK_W-1:0] dec_meta_syndrome;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      got_valid_r <= 1'b0;
      got_operand_r <= 1'b0;
      got_present_r <= 1'b0;
      got_derr_r <= 1'b0;
    end else begin
      got_valid_r <= rd_fire;
      if (rd_fire) begin
        got_operand_r <= (state_r == ST_READ_OPERAND);
        got_present_r <= o_rd_enable;
        got_derr_r <= i_beat_derr[o_rd_line][beat];
      end
    end
  end

  assign got_row = i_ram_rdata[beat];

  ehn_databuf_row_dec u_dec (
      .i_row          (got_row),
      .o_syndrome     (dec_syndrome),
      .o_meta_syndrome(dec_meta_syndrome),
      .i_fix_row      (got_row),
      .i_syndrome     (dec_syndrome),
      .i_meta_syndrome(dec_meta_syndrome),
      .o_data         (dec_data),
      .o_single       (dec_single),
      .o_double       (dec_double),
      .o_meta         (dec_meta),
      .o_meta_single  (dec_meta_single),
      .o_meta_double  (dec_meta_double)
  );

  // Poison the bad granules. A bad meta word leaves the bytes present unknown,
  // so it poisons the whole beat and marks every byte present. A beat that
  // arrived with DERR and no poison bits is poisoned whole, and so is the old
  // beat of a line read from memory in a fenced SLC set. A beat never written
  // reads as zero with no bytes.
  row_t got;
  gran_mask_t got_single;
  gran_mask_t got_double;
  logic got_meta_single;
  logic got_meta_double;

  assign got_single = got_present_r ? dec_single : '0;
  assign got_double = got_present_r ? dec_double : '0;
  assign got_meta_single = got_present_r && dec_meta_single;
  assign got_meta_double = got_present_r && dec_meta_double;

  always_comb begin
    got.data = got_present_r ? dec_data : '0;
    got.poison = got_present_r ? (dec_meta.poison | dec_double) : '0;
    got.be = got_present_r ? dec_meta.be : '0;
    if (got_present_r && (got_derr_r || (cmd_r.old_poisoned && !got_operand_r))) begin
      got.poison = '1;
    end
    if (got_meta_double) begin
      got.poison = '1;
      got.be = '1;
    end
  end

  row_t old_r;
  row_t operand_r;
  logic operand_bad_r;

  always_ff @(posedge i_clk) begin
    if (got_valid_r && !got_operand_r) begin
      old_r <= got;
    end
    if (got_valid_r && got_operand_r) begin
      operand_r <= got;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_bad_r <= 1'b0;
    end else if (got_valid_r && got_operand_r) begin
      operand_bad_r <= got_meta_double;
    end
  end

  // Report the checks from registers a cycle later
  logic check_valid_r;
  logic check_single_r;
  gran_mask_t check_bad_r;
  logic [7:0] check_syndrome_r;
  db_line_t check_line_r;
  logic [7:0] got_syndrome;

  always_comb begin
    got_syndrome = 8'(dec_meta_syndrome);
    for (int g = GRANS_PER_BEAT - 1; g >= 0; g--) begin
      if (got_double[g]) begin
        got_syndrome = 8'(dec_syndrome[g]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r  <= 1'b0;
      check_single_r <= 1'b0;
    end else begin
      check_valid_r  <= got_valid_r && ((got_double != '0) || got_meta_double);
      check_single_r <= got_valid_r && ((got_single != '0) || got_meta_single);
    end
  end

  always_ff @(posedge i_clk) begin
    if (got_valid_r) begin
      check_bad_r <= got_double | {GRANS_PER_BEAT{got_meta_double}};
      check_syndrome_r <= got_syndrome;
      check_line_r <= got_operand_r ? cmd_r.operand_line : cmd_r.line;
    end
  end

  assign o_ce = check_single_r;
  assign o_err_valid = check_valid_r;

  always_comb begin
    o_err = '0;
    o_err.sev = ERR_SEV_UNCORR;
    o_err.info[31:30] = KIND_MERGE;
    o_err.info[29:24] = check_line_r;
    o_err.info[23:16] = beat ? {check_bad_r, 4'b0} : {4'b0, check_bad_r};
    o_err.info[15:8] = 8'(cmd_r.trk);
    o_err.info[7:0] = check_syndrome_r;
  end

  // Compute on the old beat and the operand beat
  assign o_alu_valid = (state_r == ST_WAIT_ROW) && !got_valid_r;

  always_comb begin
    o_alu.trk = cmd_r.trk;
    o_alu.opcode = cmd_r.opcode;
    o_alu.op = cmd_r.op;
    o_alu.size = cmd_r.size;
    o_alu.offset = cmd_r.offset[4:0];
    o_alu.old_data = old_r.data;
    o_alu.old_poison = old_r.poison;
    o_alu.data = operand_r.data;
    o_alu.be = operand_r.be;
    o_alu.poison = operand_r.poison;
  end

  alu_rsp_t rsp_r;

  // Fields the rows do not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_rsp = ^{rsp_r.trk, rsp_r.compare_equal};

  always_ff @(posedge i_clk) begin
    if (i_alu_valid && (state_r == ST_COMPUTE)) begin
      rsp_r <= i_alu;
    end
  end

  // Write the new beat into the line and the old value into the operand line.
  // An operand row with a bad meta word cannot be trusted for its byte
  // enables, so the line keeps its old beat and the result is all poison.
  row_t put;

  always_comb begin
    if (state_r == ST_WRITE_OPERAND) begin
      put.data = operand_bad_r ? '0 : rsp_r.ret_data;
      put.poison = operand_bad_r ? '1 : rsp_r.ret_poison;
      put.be = '1;
    end else begin
      put.data = operand_bad_r ? old_r.data : rsp_r.data;
      put.poison = operand_bad_r ? old_r.poison : rsp_r.poison;
      put.be = old_r.be | rsp_r.written;
    end
  end

  logic wr_fire;

  assign o_wr_valid = ((state_r == ST_WRITE_LINE) || (state_r == ST_WRITE_OPERAND)) &&
      !i_wr_busy[beat];
  assign o_wr_beat = beat;
  assign o_wr_line = (state_r == ST_WRITE_OPERAND) ? cmd_r.operand_line : cmd_r.line;
  assign o_wr_data = put.data;
  assign o_wr_meta = {put.poison, put.be};
  assign wr_fire = o_wr_valid;

  // Tell the tracker once both rows are in the RAM
  assign o_done_valid = (state_r == ST_DONE);

  always_comb begin
    o_done.trk = cmd_r.trk;
    o_done.derr = rsp_r.derr || operand_bad_r;
    o_done.malformed = rsp_r.malformed && !operand_bad_r;
  end

  // Step through one command at a time
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (queue_valid) begin
          state_nxt = ST_READ_LINE;
        end
      end
      ST_READ_LINE: begin
        if (rd_fire) begin
          state_nxt = ST_READ_OPERAND;
        end
      end
      ST_READ_OPERAND: begin
        if (rd_fire) begin
          state_nxt = ST_WAIT_ROW;
        end
      end
      ST_WAIT_ROW: begin
        if (!got_valid_r) begin
          state_nxt = ST_COMPUTE;
        end
      end
      ST_COMPUTE: begin
        if (i_alu_valid) begin
          state_nxt = ST_WRITE_LINE;
        end
      end
      ST_WRITE_LINE: begin
        if (wr_fire) begin
          state_nxt = ST_WRITE_OPERAND;
        end
      end
      ST_WRITE_OPERAND: begin
        if (wr_fire) begin
          state_nxt = ST_DONE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_idle = (state_r == ST_IDLE) && (queue_count == '0) && !check_valid_r && !check_single_r;

  // Assertions
  a_alu_answers_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alu_valid |-> state_r == ST_COMPUTE);

  a_rows_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r != ST_IDLE |-> cmd_r.line != cmd_r.operand_line);

  a_cmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_cmd_valid));

endmodule
