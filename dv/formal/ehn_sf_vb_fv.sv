// Victim-buffer one-entry-per-line properties

module ehn_sf_vb_fv
  import ehn_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [          11:0] i_wdog_limit,
    input  logic                        i_alloc_valid,
    input  vb_alloc_t                   i_alloc,
    input  logic                        i_snp_ready,
    input  logic                        i_snp_done_valid,
    input  snp_done_t                   i_snp_done,
    input  logic                        i_vpass_ready,
    input  logic                        i_done_valid,
    input  vb_id_t                      i_done_idx,
    input  logic                        i_done_slc,
    input  logic                        i_slc_done_valid,
    input  slc_ddone_t                  i_slc_done,
    input  logic                        i_absorb_clear,
    output logic                        o_avail,
    output logic       [VB_ENTRIES-1:0] o_valid,
    output line_addr_t [VB_ENTRIES-1:0] o_addr,
    output logic       [VB_ENTRIES-1:0] o_freed,
    output logic                        o_snp_valid,
    output snp_cmd_t                    o_snp,
    output logic                        o_vpass_valid,
    output vb_pass_t                    o_vpass
);

  // Address bits of the lines in the proof
  localparam int LINE_BITS = 2;

  logic avail;
  vb_id_t alloc_idx;
  logic [VB_ENTRIES-1:0] valid;
  line_addr_t [VB_ENTRIES-1:0] addr;
  logic [VB_ENTRIES-1:0] freed;

  ehn_sf_vb u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wdog_limit    (i_wdog_limit),
      .o_avail         (avail),
      .o_alloc_idx     (alloc_idx),
      .o_alloc_owner   (),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc         (i_alloc),
      .o_valid         (valid),
      .o_addr          (addr),
      .o_freed         (freed),
      .o_snp_valid     (o_snp_valid),
      .o_snp           (o_snp),
      .i_snp_ready     (i_snp_ready),
      .i_snp_done_valid(i_snp_done_valid),
      .i_snp_done      (i_snp_done),
      .o_vpass_valid   (o_vpass_valid),
      .o_vpass         (o_vpass),
      .i_vpass_ready   (i_vpass_ready),
      .i_done_valid    (i_done_valid),
      .i_done_idx      (i_done_idx),
      .i_done_slc      (i_done_slc),
      .i_slc_done_valid(i_slc_done_valid),
      .i_slc_done      (i_slc_done),
      .o_free_valid    (),
      .o_free_line     (),
      .o_abort_valid   (),
      .o_abort_owner   (),
      .i_absorb_clear  (i_absorb_clear),
      .o_absorbed      (),
      .o_absorb_addr   (),
      .o_err_valid     (),
      .o_err           (),
      .o_idle          ()
  );

  assign o_avail = avail;
  assign o_valid = valid;
  assign o_addr  = addr;
  assign o_freed = freed;

  // Allocation as the snoop filter makes it: into a free entry, for a line
  // that no live entry holds
  logic [VB_ENTRIES-1:0] held;
  logic alloc_legal;

  always_comb begin
    for (int v = 0; v < VB_ENTRIES; v++) begin
      held[v] = valid[v] && (addr[v] == i_alloc.addr);
    end
  end

  assign alloc_legal = !i_alloc_valid || (avail && held == '0);

  // Entries that share a line, and entries whose line or valid bit changed
  // outside an allocation or a reported free
  logic [VB_ENTRIES-1:0] valid_r;
  line_addr_t [VB_ENTRIES-1:0] addr_r;
  logic [VB_ENTRIES-1:0] alloc_r;
  logic [VB_ENTRIES-1:0] shared;
  logic [VB_ENTRIES-1:0] moved;
  logic [VB_ENTRIES-1:0] unreported;
  logic [VB_ENTRIES-1:0] taken_busy;
  logic [VB_ENTRIES-1:0] line_again;
  logic [VB_ENTRIES-1:0] in_range;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      alloc_r <= '0;
    end else begin
      valid_r <= valid;
      alloc_r <= i_alloc_valid ? (VB_ENTRIES'(1) << alloc_idx) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r <= addr;
  end

  always_comb begin
    for (int v = 0; v < VB_ENTRIES; v++) begin
      shared[v] = 1'b0;
      for (int w = 0; w < VB_ENTRIES; w++) begin
        if (w != v) begin
          shared[v] = shared[v] || (valid[v] && valid[w] && addr[v] == addr[w]);
        end
      end
      moved[v] = valid_r[v] && valid[v] && !alloc_r[v] && addr[v] != addr_r[v];
      unreported[v] = valid_r[v] && !valid[v] && !freed[v];
      taken_busy[v] = alloc_r[v] && valid_r[v];
      line_again[v] = freed[v] && addr[v] == i_alloc.addr;
      in_range[v] = valid[v] && addr[v] < line_addr_t'(1 << LINE_BITS);
    end
  end

`ifdef FORMAL
  // Start in reset, then allocate legally among a few lines
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (alloc_legal);
    assume (i_alloc.addr < line_addr_t'(1 << LINE_BITS));
  end

  // Properties as immediate assertions
  always_comb begin
    if (started_r && i_rst_n) begin
      f_lines_in_range : assert (in_range == valid);
      f_one_entry_per_line : assert (shared == '0);
      f_line_kept : assert (moved == '0);
      f_free_reported : assert (unreported == '0);
      f_alloc_into_free : assert (taken_busy == '0);
    end
  end

  // Reach a line that returns to the buffer as its entry is freed
  always_comb begin
    if (started_r && i_rst_n) begin
      c_line_again : cover (i_alloc_valid && (line_again != '0));
    end
  end
`else
  // Properties
  a_alloc_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_legal)
  else $error("allocation of line %h, which the buffer holds or has no room for", i_alloc.addr);

  a_one_entry_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared == '0)
  else $error("two entries hold one line: %b", shared);

  a_line_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) moved == '0)
  else $error("entry line changed while valid: %b", moved);

  a_free_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unreported == '0)
  else $error("entry freed without o_freed: %b", unreported);

  a_alloc_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_busy == '0)
  else $error("allocation into a valid entry: %b", taken_busy);
`endif

endmodule
