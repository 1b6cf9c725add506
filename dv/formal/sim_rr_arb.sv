// Round-robin arbiter properties under random requests

module sim_rr_arb;

  localparam int SIZES = 4;
  localparam int WIDEST = 48;
  localparam int REQUESTERS[SIZES] = '{4, 5, 16, 48};
  localparam int CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic [SIZES-1:0][WIDEST-1:0] req;
  logic [SIZES-1:0] advance;
  logic [SIZES-1:0][5:0] watch;
  logic [SIZES-1:0][5:0] wait_count;
  int longest[SIZES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar i = 0; i < SIZES; i++) begin : g_arb
    localparam int N = REQUESTERS[i];
    localparam int IDX_W = $clog2(N);

    logic [IDX_W-1:0] wait_now;

    ehn_rr_arb_fv #(
        .N(N)
    ) u_fv (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_req    (req[i][N-1:0]),
        .i_advance(advance[i]),
        .i_watch  (watch[i][IDX_W-1:0]),
        .o_wait   (wait_now)
    );

    assign wait_count[i] = 6'(wait_now);

    int worst = 0;

    always_ff @(posedge clk) begin
      if (32'(wait_count[i]) > worst) begin
        worst <= 32'(wait_count[i]);
      end
    end

    assign longest[i] = worst;
  end

  initial begin
    int req_percent;
    int advance_percent;

    rst_n = 1'b0;
    req = '0;
    advance = '0;
    for (int i = 0; i < SIZES; i++) begin
      watch[i] = 6'($urandom_range(REQUESTERS[i] - 1));
    end
    req_percent = 50;
    advance_percent = 50;
    $display("sim_rr_arb: %0d cycles, 4, 5, 16 and 48 requesters", CYCLES);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Change the load every few hundred cycles, with a full load now and then
      if (cycle % 500 == 0) begin
        req_percent = (cycle % 2000 == 0) ? 100 : 5 + 30 * $urandom_range(3);
        advance_percent = 30 + 35 * $urandom_range(2);
        $display("sim_rr_arb: cycle %0d, request %0d%%, advance %0d%%", cycle, req_percent,
                 advance_percent);
      end

      // Reset in mid-traffic and pick new watched requesters
      if (cycle % 5000 == 4999) begin
        rst_n = 1'b0;
        for (int i = 0; i < SIZES; i++) begin
          watch[i] = 6'($urandom_range(REQUESTERS[i] - 1));
        end
      end else begin
        rst_n = 1'b1;
      end

      // Requests rise at random and mostly stay up, so most are held until granted
      for (int i = 0; i < SIZES; i++) begin
        for (int r = 0; r < REQUESTERS[i]; r++) begin
          if (!req[i][r]) begin
            req[i][r] = ($urandom_range(99) < req_percent);
          end else if ($urandom_range(99) < 5) begin
            req[i][r] = 1'b0;
          end
        end
        advance[i] = ($urandom_range(99) < advance_percent);
      end
    end

    foreach (longest[i]) begin
      $display("sim_rr_arb: %0d requesters, longest wait %0d other grants", REQUESTERS[i],
               longest[i]);
      if (longest[i] == 0) $fatal(1, "sim_rr_arb: watched requester never waited");
    end
    $display("sim_rr_arb: passed");
    $finish;
  end

endmodule
