// Engine testbench
module tb_eng;

  import imb_pkg::*;
  import imb_sched_pkg::*;

  localparam int unsigned N_STEPS = 192;
  localparam int unsigned N_A_EXT = 4;
  localparam int unsigned N_B_EXT = 4;
  localparam int unsigned N_COEF = 8;
  localparam int unsigned N_REGS = 64;
  localparam int unsigned WATCHDOG_CLOCKS = 200_000;

  localparam q_t Q_MAX = 32'sh7fff_ffff;
  localparam q_t Q_MIN = -32'sh8000_0000;

  // Build reset values with the word extremes in them
  function automatic logic [N_REGS-1:0][31:0] reset_pattern();
    logic [N_REGS-1:0][31:0] pattern;
    for (int r = 0; r < N_REGS; r++) begin
      case (r % 8)
        0: pattern[r] = Q_MAX;
        1: pattern[r] = Q_MIN;
        2: pattern[r] = '0;
        3: pattern[r] = 32'h0010_0000;
        default: pattern[r] = 32'(r) * 32'h9e37_79b9;
      endcase
    end
    return pattern;
  endfunction

  localparam logic [N_REGS-1:0][31:0] REG_RESET = reset_pattern();

  logic clk;
  logic rst_n;
  logic start;
  step_idx_t pc;
  step_idx_t pc_nxt;
  step_t step;
  q_t [N_A_EXT-1:0] a_ext;
  coef_t [N_B_EXT-1:0] b_ext;
  logic [4:0] shift_ext;
  q_t [N_COEF-1:0] coef;
  q_t [15:0] lim_lo;
  q_t [15:0] lim_hi;
  logic [N_COND-1:0] cond;
  q_t [N_REGS-1:0] regs;
  logic [N_FLAGS-1:0] flags;
  logic wb;
  logic [IDX_W-1:0] wb_idx;
  q_t wb_data;
  logic busy;
  logic done;

  step_t table_r[N_STEPS];

  assign step = table_r[pc_nxt];

  imb_eng #(
      .N_STEPS(N_STEPS),
      .N_A_EXT(N_A_EXT),
      .N_B_EXT(N_B_EXT),
      .N_COEF(N_COEF),
      .REG_RESET(REG_RESET)
  ) u_eng (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .o_pc(pc),
      .o_pc_nxt(pc_nxt),
      .i_step(step),
      .i_a_ext(a_ext),
      .i_b_ext(b_ext),
      .i_shift_ext(shift_ext),
      .i_coef(coef),
      .i_lim_lo(lim_lo),
      .i_lim_hi(lim_hi),
      .i_cond(cond),
      .o_reg(regs),
      .o_flags(flags),
      .o_wb(wb),
      .o_wb_idx(wb_idx),
      .o_wb_data(wb_data),
      .o_busy(busy),
      .o_done(done)
  );

  // Run the clock and the watchdog
  longint unsigned clocks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED: watchdog after %0d clocks", clocks);
      $fatal(1);
    end
  end

  // Draw operands weighted towards the extremes
  function automatic q_t random_word();
    unique case ($urandom_range(
        0, 9
    ))
      0: return Q_MAX;
      1: return Q_MIN;
      2: return '0;
      3: return q_t'($urandom_range(0, 15)) - 8;
      4: return q_t'(int'($urandom_range(0, 1 << 23)) - (1 << 22));
      5: return q_t'(int'($urandom_range(0, 1 << 28)) - (1 << 27));
      default: return q_t'($urandom);
    endcase
  endfunction

  function automatic coef_t random_coef();
    unique case ($urandom_range(
        0, 7
    ))
      0: return 18'sh1_ffff;
      1: return -18'sh2_0000;
      2: return '0;
      3: return coef_t'($urandom_range(0, 7)) - 4;
      4: return 18'sh0_4000;
      default: return coef_t'($urandom);
    endcase
  endfunction

  // Draw a table that honours the three-step rule
  function automatic logic [IDX_W-1:0] pick_register(int k, int last_write[N_REGS]);
    logic [IDX_W-1:0] r;
    do begin
      r = IDX_W'($urandom);
    end while (k - last_write[r] < 3);
    return r;
  endfunction

  task automatic build_table();
    int last_write[N_REGS];
    step_t s;
    for (int r = 0; r < N_REGS; r++) last_write[r] = -3;
    for (int k = 0; k < int'(N_STEPS); k++) begin
      s = '0;
      s.mac = ($urandom_range(0, 9) != 0);
      s.start = ($urandom_range(0, 9) < 3);
      s.a_src = a_src_e'($urandom_range(0, 3));
      s.b_src = b_src_e'($urandom_range(0, 3));
      unique case (s.a_src)
        A_REG:   s.a_idx = pick_register(k, last_write);
        A_EXT:   s.a_idx = IDX_W'($urandom_range(0, N_A_EXT - 1));
        A_COEF:  s.a_idx = IDX_W'($urandom_range(0, N_COEF - 1));
        default: s.a_idx = IDX_W'($urandom);
      endcase
      unique case (s.b_src)
        B_REG:   s.b_idx = pick_register(k, last_write);
        B_EXT:   s.b_idx = IDX_W'($urandom_range(0, N_B_EXT - 1));
        B_COEF:  s.b_idx = IDX_W'($urandom_range(0, N_COEF - 1));
        default: s.b_idx = IDX_W'($urandom);
      endcase
      s.b_imm = random_coef();
      s.shift_ext = ($urandom_range(0, 7) == 0);
      s.shift = ($urandom_range(0, 1) != 0) ? 5'($urandom) : 5'($urandom_range(12, 20));
      s.wb = ($urandom_range(0, 9) < 7);
      s.wb_idx = IDX_W'($urandom);
      s.lim = ($urandom_range(0, 1) != 0) ? 4'($urandom) : '0;
      s.pred_en = ($urandom_range(0, 9) < 3);
      s.pred_pol = 1'($urandom);
      s.pred_idx = 4'($urandom);
      s.flag_mode = flag_mode_e'($urandom_range(0, 2));
      s.flag_idx = 3'($urandom);
      if (s.mac && s.wb) last_write[s.wb_idx] = k;
      table_r[k] = s;
    end
  endtask

  // Draw the bank and the limit pairs of a tick
  task automatic build_bank();
    q_t first;
    q_t second;
    for (int i = 0; i < int'(N_COEF); i++) coef[i] = random_word();
    for (int p = 0; p < 16; p++) begin
      first  = random_word();
      second = random_word();
      if ($urandom_range(0, 9) != 0 && first > second) begin
        lim_lo[p] = second;
        lim_hi[p] = first;
      end else begin
        lim_lo[p] = first;
        lim_hi[p] = second;
      end
    end
  endtask

  // Drive the per-clock inputs on the falling edge
  logic churn;

  always @(negedge clk) begin
    if (churn) begin
      for (int i = 0; i < int'(N_A_EXT); i++) a_ext[i] <= random_word();
      for (int i = 0; i < int'(N_B_EXT); i++) b_ext[i] <= random_coef();
      shift_ext <= 5'($urandom);
      cond <= N_COND'($urandom);
    end
  end

  // Log every step at its write-back
  int log_fd;
  int tick;
  int since_start;
  int errors;
  q_t a_seen[N_STEPS];
  coef_t b_seen[N_STEPS];
  logic [4:0] shift_seen[N_STEPS];

  function automatic void fail(string what);
    errors++;
    $display("  error at tick %0d clock %0d: %s", tick, since_start, what);
  endfunction

  logic rst_seen_n;

  always @(posedge clk) begin
    int k;
    step_t s;
    rst_seen_n <= rst_n;
    if (!rst_n) begin
      if (rst_seen_n) $fdisplay(log_fd, "X");
      since_start <= 1 << 20;
    end else begin
      k = since_start + 1;
      if (start) k = 0;
      since_start <= k;

      // Record the operands in the read clock
      if (!start && k >= 1 && k <= int'(N_STEPS)) begin
        s = table_r[k-1];
        if (pc != step_idx_t'(k - 1)) fail($sformatf("o_pc %0d, expected %0d", pc, k - 1));
        a_seen[k-1] = a_ext[s.a_idx%N_A_EXT];
        b_seen[k-1] = b_ext[s.b_idx%N_B_EXT];
        shift_seen[k-1] = shift_ext;
      end

      // Log the result in the write-back clock
      if (!start && k >= 3 && k <= int'(N_STEPS) + 2) begin
        s = table_r[k-3];
        $fdisplay(log_fd, "W %0d %0d %016h %08h %05h %02h %02h %08h %08h %02h %0d %0d %08h", tick,
                  k - 3, s, a_seen[k-3], b_seen[k-3], shift_seen[k-3], cond, lim_lo[s.lim],
                  lim_hi[s.lim], flags, wb, wb_idx, wb_data);
      end

      // Check the busy and done windows
      if (!start && k >= 1 && k <= int'(N_STEPS) + 2 && !busy) fail("o_busy low inside the tick");
      if ((k == 0 || k > int'(N_STEPS) + 2) && busy) fail("o_busy high outside the tick");
      if (done != (!start && k == int'(N_STEPS) + 3)) fail($sformatf("o_done %0d", done));
      if (done) begin
        $fwrite(log_fd, "D %0d %02h", tick, flags);
        for (int r = 0; r < int'(N_REGS); r++) $fwrite(log_fd, " %08h", regs[r]);
        $fwrite(log_fd, "\n");
      end
    end
  end

  // Run the ticks
  int seed;
  int ticks;
  int reset_tick;
  string test_case;
  longint start_time;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 20;
    if (!$value$plusargs("case=%s", test_case)) test_case = "random";
    void'($urandom(seed));
    start_time = $time;
    $display("eng: case %s, seed %0d, %0d ticks of %0d steps", test_case, seed, ticks, N_STEPS);

    log_fd = $fopen("eng.log", "w");
    $fwrite(log_fd, "I");
    for (int r = 0; r < int'(N_REGS); r++) $fwrite(log_fd, " %08h", REG_RESET[r]);
    $fwrite(log_fd, "\n");

    $fflush();
    $system("date +'eng: wall clock at start %T'");
    clocks = 0;
    errors = 0;
    rst_seen_n = 1'b1;
    since_start = 1 << 20;
    churn = 1'b1;
    start = 1'b0;
    rst_n = 1'b0;
    build_bank();
    build_table();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Check the reset state
    @(negedge clk);
    if (regs != REG_RESET) fail("register file differs from REG_RESET after reset");
    if (flags != '0) fail("flags set after reset");
    if (busy || done) fail("busy or done after reset");

    reset_tick = (test_case == "reset") ? 2 + $urandom_range(0, ticks - 4) : -1;
    for (tick = 0; tick < ticks; tick++) begin
      build_table();
      build_bank();
      if (tick == 0) begin
        // Round a product that sits exactly at the accumulator maximum
        coef[0] = 32'sd654471207;
        if (!table_r[0].mac) table_r[0].wb = 1'b0;
        table_r[0].mac = 1'b1;
        table_r[0].start = 1'b1;
        table_r[0].a_src = A_COEF;
        table_r[0].b_src = B_IMM;
        table_r[0].b_imm = 18'sd105;
        table_r[0].shift_ext = 1'b0;
        table_r[0].shift = 5'd1;
      end
      $fwrite(log_fd, "C %0d", tick);
      for (int i = 0; i < int'(N_COEF); i++) $fwrite(log_fd, " %08h", coef[i]);
      $fwrite(log_fd, "\n");
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;

      if (tick == reset_tick) begin
        // Reset in mid-tick, then start in the first clock after it
        repeat ($urandom_range(1, N_STEPS)) @(negedge clk);
        $display("eng: reset in tick %0d", tick);
        rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
        if (regs != REG_RESET) fail("register file differs from REG_RESET after reset");
        if (flags != '0) fail("flags set after mid-tick reset");
        if (busy) fail("busy after mid-tick reset");
        continue;
      end

      // Wait for completion with a few idle clocks
      repeat (N_STEPS + 3 + $urandom_range(0, 5)) @(negedge clk);
      if (tick % 5 == 0) $display("eng: tick %0d done, %0d errors", tick, errors);
    end
    repeat (4) @(negedge clk);
    $fclose(log_fd);

    $display("eng: %0d clocks simulated", clocks);
    $fflush();
    $system("date +'eng: wall clock at end %T'");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
