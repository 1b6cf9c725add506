// Victim-buffer properties under random traffic

module sim_sf_vb;

  import ehn_pkg::*;

  localparam int CYCLES = 20000;
  localparam int LINES = 6;

  // Snoop or victim pass waiting for its answer
  typedef struct {
    int unsigned due;
    owner_t owner;
    vb_id_t index;
    db_line_t line;
  } answer_t;

  logic clk;
  logic rst_n;
  logic [11:0] wdog_limit;
  logic alloc_valid;
  vb_alloc_t alloc;
  logic snp_ready;
  logic snp_done_valid;
  snp_done_t snp_done;
  logic vpass_ready;
  logic done_valid;
  vb_id_t done_idx;
  logic done_slc;
  logic slc_done_valid;
  slc_ddone_t slc_done;
  logic absorb_clear;
  logic avail;
  logic [VB_ENTRIES-1:0] valid;
  line_addr_t [VB_ENTRIES-1:0] addr;
  logic [VB_ENTRIES-1:0] freed;
  logic snp_valid;
  snp_cmd_t snp;
  logic vpass_valid;
  vb_pass_t vpass;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ehn_sf_vb_fv u_fv (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_wdog_limit    (wdog_limit),
      .i_alloc_valid   (alloc_valid),
      .i_alloc         (alloc),
      .i_snp_ready     (snp_ready),
      .i_snp_done_valid(snp_done_valid),
      .i_snp_done      (snp_done),
      .i_vpass_ready   (vpass_ready),
      .i_done_valid    (done_valid),
      .i_done_idx      (done_idx),
      .i_done_slc      (done_slc),
      .i_slc_done_valid(slc_done_valid),
      .i_slc_done      (slc_done),
      .i_absorb_clear  (absorb_clear),
      .o_avail         (avail),
      .o_valid         (valid),
      .o_addr          (addr),
      .o_freed         (freed),
      .o_snp_valid     (snp_valid),
      .o_snp           (snp),
      .o_vpass_valid   (vpass_valid),
      .o_vpass         (vpass)
  );

  answer_t gathers[$];
  answer_t writes[$];
  answer_t fills[$];
  int unsigned cycle;
  int allocs;
  int reused;
  int expired_gathers;
  line_addr_t last_freed[VB_ENTRIES];

  // Pick a line that no live entry holds, or report that none is left
  function automatic logic pick_line(output line_addr_t line);
    line_addr_t choices[$];
    for (int l = 0; l < LINES; l++) begin
      logic held;
      held = 1'b0;
      for (int v = 0; v < VB_ENTRIES; v++) begin
        held = held || (valid[v] && addr[v] == line_addr_t'(l));
      end
      if (!held) begin
        choices.push_back(line_addr_t'(l));
      end
    end
    if (choices.size() == 0) begin
      return 1'b0;
    end
    line = choices[$urandom_range(choices.size()-1)];
    return 1'b1;
  endfunction

  // Drive one cycle of random traffic from the values before the edge
  task automatic drive();
    line_addr_t line;

    alloc_valid = 1'b0;
    alloc = '0;
    if (avail && $urandom_range(99) < 30 && pick_line(line)) begin
      alloc_valid = 1'b1;
      alloc.addr = line;
      alloc.presence = ($urandom_range(3) == 0) ? '0 : rnf_vec_t'($urandom);
      alloc.owner = rnf_idx_t'($urandom);
      alloc.line = db_line_t'($urandom);
      for (int v = 0; v < VB_ENTRIES; v++) begin
        if (freed[v] && addr[v] == line) begin
          reused++;
        end
      end
      allocs++;
    end

    snp_ready = ($urandom_range(99) < 70);
    vpass_ready = ($urandom_range(99) < 70);
    absorb_clear = ($urandom_range(999) == 0);

    // Answer the oldest snoop gather that is due
    snp_done_valid = 1'b0;
    snp_done = '0;
    if (gathers.size() != 0 && gathers[0].due <= cycle) begin
      snp_done_valid = 1'b1;
      snp_done.owner = gathers[0].owner;
      snp_done.result.got_data = $urandom_range(1);
      snp_done.result.data_pd = $urandom_range(1);
      gathers.pop_front();
    end

    // Finish the oldest victim write that is due, some of them into the SLC
    done_valid = 1'b0;
    done_idx   = '0;
    done_slc   = 1'b0;
    if (writes.size() != 0 && writes[0].due <= cycle) begin
      done_valid = 1'b1;
      done_idx   = writes[0].index;
      done_slc   = ($urandom_range(3) == 0);
      if (done_slc) begin
        fills.push_back('{cycle + $urandom_range(8, 1), '0, writes[0].index, writes[0].line});
      end
      writes.pop_front();
    end

    slc_done_valid = 1'b0;
    slc_done = '0;
    if (fills.size() != 0 && fills[0].due <= cycle) begin
      slc_done_valid = 1'b1;
      slc_done.op = SLC_DCMD_WRITE;
      slc_done.line = fills[0].line;
      fills.pop_front();
    end
  endtask

  // Note what the buffer issues in this cycle, and drop the gathers it absorbed
  task automatic observe();
    if (snp_valid && snp_ready) begin
      gathers.push_back('{cycle + $urandom_range(40, 2), snp.owner, '0, '0});
    end
    if (vpass_valid && vpass_ready) begin
      writes.push_back('{cycle + $urandom_range(12, 2), '0, vpass.vb, vpass.line});
    end
    if (u_fv.u_dut.abort_valid_r) begin
      for (int i = gathers.size() - 1; i >= 0; i--) begin
        if (gathers[i].owner == u_fv.u_dut.abort_owner_r) begin
          gathers.delete(i);
          expired_gathers++;
        end
      end
    end
  endtask

  initial begin
    allocs = 0;
    reused = 0;
    expired_gathers = 0;
    cycle = 0;
    rst_n = 1'b0;
    wdog_limit = 12'd1;
    alloc_valid = 1'b0;
    alloc = '0;
    snp_ready = 1'b0;
    snp_done_valid = 1'b0;
    snp_done = '0;
    vpass_ready = 1'b0;
    done_valid = 1'b0;
    done_idx = '0;
    done_slc = 1'b0;
    slc_done_valid = 1'b0;
    slc_done = '0;
    absorb_clear = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("sim_sf_vb: reset released, %0d cycles of random traffic over %0d lines", CYCLES,
             LINES);

    // Run random traffic
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      drive();
      observe();
      @(posedge clk);
      #1;
      if (cycle % 5000 == 4999) begin
        $display("sim_sf_vb: cycle %0d, %0d allocations, %0d of a line just freed", cycle + 1,
                 allocs, reused);
      end
    end

    $display("sim_sf_vb: %0d allocations, %0d of a line just freed, %0d gathers absorbed", allocs,
             reused, expired_gathers);
    if (reused == 0) begin
      $error("sim_sf_vb: no line returned to the buffer as its entry was freed");
    end
    $finish;
  end

endmodule
