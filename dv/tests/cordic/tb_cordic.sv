// CORDIC testbench
module tb_cordic;

  import imb_pkg::*;
  import imb_sched_pkg::*;

  localparam int unsigned TICK_CLOCKS = 360;
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;
  localparam q_t Q_MAX = 32'sh7fff_ffff;
  localparam q_t Q_MIN = -32'sh8000_0000;

  logic clk;
  logic rst_n;
  logic start;
  logic req;
  cordic_owner_e owner;
  cordic_mode_e mode;
  q_t x;
  q_t y;
  q_t z;
  logic valid;
  cordic_owner_e valid_owner;
  q_t result_x;
  q_t result_y;
  q_t result_z;

  imb_cordic u_cordic (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_req(req),
      .i_owner(owner),
      .i_mode(mode),
      .i_x(x),
      .i_y(y),
      .i_z(z),
      .o_valid(valid),
      .o_owner(valid_owner),
      .o_x(result_x),
      .o_y(result_y),
      .o_z(result_z)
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

  // Queue directed operands ahead of the random ones
  typedef struct {
    q_t x;
    q_t y;
    q_t z;
  } operands_t;

  operands_t directed[3][$];

  function automatic q_t pu(real value);
    return q_t'($rtoi(value * 1048576.0));
  endfunction

  task automatic add_directed();
    q_t  angle;
    real vp;
    // Rotate the unit vector around the quadrant boundaries
    for (int quarter = -2; quarter <= 2; quarter++) begin
      for (int delta = -2; delta <= 2; delta++) begin
        angle = q_t'(quarter * (1 << 18) + delta);
        directed[CORDIC_ROT].push_back('{x: Q_ONE, y: '0, z: angle});
      end
    end
    for (int k = 0; k < 64; k++) begin
      directed[CORDIC_ROT].push_back('{x: Q_ONE, y: '0, z: q_t'(k * 16384)});
    end
    directed[CORDIC_ROT].push_back('{x: Q_ONE, y: '0, z: 32'h7ff8_0000});
    directed[CORDIC_ROT].push_back('{x: Q_MAX, y: Q_MAX, z: q_t'(1 << 17)});
    directed[CORDIC_ROT].push_back('{x: Q_MIN, y: Q_MIN, z: q_t'(-(1 << 17))});
    directed[CORDIC_ROT].push_back('{x: '0, y: '0, z: '0});

    // Vector on the axes, the diagonals and at the extremes
    directed[CORDIC_VEC].push_back('{x: Q_ONE, y: '0, z: '0});
    directed[CORDIC_VEC].push_back('{x: -Q_ONE, y: '0, z: '0});
    directed[CORDIC_VEC].push_back('{x: '0, y: Q_ONE, z: '0});
    directed[CORDIC_VEC].push_back('{x: '0, y: -Q_ONE, z: '0});
    directed[CORDIC_VEC].push_back('{x: Q_ONE, y: Q_ONE, z: '0});
    directed[CORDIC_VEC].push_back('{x: -Q_ONE, y: -Q_ONE, z: '0});
    directed[CORDIC_VEC].push_back('{x: -Q_ONE, y: -1, z: '0});
    directed[CORDIC_VEC].push_back('{x: '0, y: '0, z: '0});
    directed[CORDIC_VEC].push_back('{x: Q_MAX, y: Q_MAX, z: '0});
    directed[CORDIC_VEC].push_back('{x: Q_MIN, y: Q_MIN, z: '0});
    directed[CORDIC_VEC].push_back('{x: Q_MIN, y: '0, z: '0});

    // Divide over the DC-link range 0.3 .. 2 pu, then the special operands
    for (int k = 0; k <= 40; k++) begin
      vp = 0.3 + 1.7 * k / 40.0;
      directed[CORDIC_LIN].push_back('{x: pu(vp), y: Q_ONE, z: '0});
    end
    directed[CORDIC_LIN].push_back('{x: Q_ONE, y: '0, z: '0});
    directed[CORDIC_LIN].push_back('{x: '0, y: Q_ONE, z: '0});
    directed[CORDIC_LIN].push_back('{x: -Q_ONE, y: -Q_ONE, z: '0});
    directed[CORDIC_LIN].push_back('{x: 1, y: Q_ONE, z: '0});
    directed[CORDIC_LIN].push_back('{x: Q_MAX, y: 1, z: '0});
    directed[CORDIC_LIN].push_back('{x: Q_MAX, y: Q_MIN, z: '0});
    directed[CORDIC_LIN].push_back('{x: Q_ONE, y: -1, z: '0});
    directed[CORDIC_LIN].push_back('{x: Q_ONE, y: Q_MAX, z: '0});
    directed[CORDIC_LIN].push_back('{x: 3, y: -3, z: '0});
  endtask

  // Draw operands of a realistic size, with some full-range words
  function automatic q_t random_pu(int max_milli);
    return q_t'(longint'($urandom_range(0, 2 * max_milli)) - max_milli) * 1048576 / 1000;
  endfunction

  function automatic operands_t random_operands(cordic_mode_e op_mode);
    operands_t ops;
    bit full = ($urandom_range(0, 9) == 0);
    ops.z = q_t'($urandom);
    unique case (op_mode)
      CORDIC_ROT: begin
        ops.x = full ? q_t'($urandom) : random_pu(2000);
        ops.y = full ? q_t'($urandom) : random_pu(2000);
      end
      CORDIC_VEC: begin
        ops.x = full ? q_t'($urandom) : random_pu(($urandom_range(0, 1) != 0) ? 2000 : 50);
        ops.y = full ? q_t'($urandom) : random_pu(($urandom_range(0, 1) != 0) ? 2000 : 50);
      end
      default: begin
        ops.x = full ? q_t'($urandom) : q_t'($urandom_range(300, 2000)) * 1048576 / 1000;
        ops.y = full ? q_t'($urandom) : random_pu(2000);
      end
    endcase
    return ops;
  endfunction

  // Track each request and its expected completion clock
  int log_fd;
  int errors;
  int issued;
  int completed;
  longint unsigned due_clock[$];
  cordic_owner_e due_owner[$];
  operands_t due_ops[$];
  cordic_mode_e due_mode[$];

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("  error at clock %0d: %s", clocks, what);
  endfunction

  logic rst_prev_n;

  always @(posedge clk) begin
    rst_prev_n <= rst_n;
    if (!rst_n) begin
      due_clock.delete();
      due_owner.delete();
      due_ops.delete();
      due_mode.delete();
      if (valid && !rst_prev_n && clocks > 0) fail("valid during reset");
    end else begin
      if (req) begin
        due_clock.push_back(clocks + CORDIC_LAT);
        due_owner.push_back(owner);
        due_ops.push_back('{x: x, y: y, z: z});
        due_mode.push_back(mode);
      end
      if (due_clock.size() != 0 && due_clock[0] == clocks) begin
        if (!valid) fail("no result CORDIC_LAT clocks after the request");
        if (valid_owner != due_owner[0]) fail("result returned to the wrong owner");
        $fdisplay(log_fd, "O %0d %08h %08h %08h %08h %08h %08h", due_mode[0], due_ops[0].x,
                  due_ops[0].y, due_ops[0].z, result_x, result_y, result_z);
        completed++;
        void'(due_clock.pop_front());
        void'(due_owner.pop_front());
        void'(due_ops.pop_front());
        void'(due_mode.pop_front());
      end else if (valid) begin
        fail("valid without a request");
      end
    end
  end

  // Drive one tick with a request in every slot
  logic quiet;

  task automatic run_tick(bit skip_slots);
    operands_t ops;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    for (int clock = 1; clock < int'(TICK_CLOCKS); clock++) begin
      for (int s = 0; s < int'(N_SLOTS); s++) begin
        if (clock == int'(CORDIC_SLOTS[s].offset) && !skip_slots && !quiet) begin
          if (directed[CORDIC_SLOTS[s].mode].size() != 0) begin
            ops = directed[CORDIC_SLOTS[s].mode].pop_front();
          end else begin
            ops = random_operands(CORDIC_SLOTS[s].mode);
          end
          req = 1'b1;
          owner = CORDIC_SLOTS[s].owner;
          mode = CORDIC_SLOTS[s].mode;
          x = ops.x;
          y = ops.y;
          z = ops.z;
          issued++;
        end
      end
      @(negedge clk);
      req = 1'b0;
      owner = cordic_owner_e'($urandom_range(0, 2));
      mode = cordic_mode_e'($urandom_range(0, 2));
      x = q_t'($urandom);
      y = q_t'($urandom);
      z = q_t'($urandom);
    end
  endtask

  // Run the case
  int seed;
  int ticks;
  string test_case;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 100;
    if (!$value$plusargs("case=%s", test_case)) test_case = "random";
    void'($urandom(seed));
    $display("cordic: case %s, seed %0d, %0d ticks", test_case, seed, ticks);
    $fflush();
    $system("date +'cordic: wall clock at start %T'");

    log_fd = $fopen("cordic.log", "w");
    clocks = 0;
    errors = 0;
    issued = 0;
    completed = 0;
    start = 1'b0;
    quiet = 1'b0;
    req = 1'b0;
    owner = OWN_NONE;
    mode = CORDIC_ROT;
    x = '0;
    y = '0;
    z = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (test_case != "stray" && test_case != "owner") add_directed();

    if (test_case == "stray" || test_case == "owner") begin
      // Request between slots or as the wrong owner, which must trip the slot assertion
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      repeat (CORDIC_SLOTS[0].offset - 1 + (test_case == "stray" ? 3 : 0)) @(negedge clk);
      req   = 1'b1;
      owner = (test_case == "owner") ? OWN_SYNC : CORDIC_SLOTS[0].owner;
      mode  = CORDIC_SLOTS[0].mode;
      @(negedge clk);
      req = 1'b0;
      repeat (CORDIC_LAT + 4) @(negedge clk);
      $display("TEST FAILED: the %s request was not reported", test_case);
      $fatal(1);
    end

    for (int tick = 0; tick < ticks; tick++) begin
      if (test_case == "reset" && tick == ticks / 2) begin
        // Reset while an operation runs, then request in the next slot
        fork
          run_tick(1'b0);
          begin
            repeat (CORDIC_SLOTS[2].offset + 5) @(negedge clk);
            $display("cordic: reset during an operation in tick %0d", tick);
            rst_n = 1'b0;
            quiet = 1'b1;
            @(negedge clk);
            rst_n = 1'b1;
          end
        join
        quiet = 1'b0;
        continue;
      end
      run_tick(1'b0);
      if (tick % 25 == 0)
        $display("cordic: tick %0d, %0d results, %0d errors", tick, completed, errors);
    end
    repeat (CORDIC_LAT + 4) @(negedge clk);
    $fclose(log_fd);

    if (completed == 0) fail("no results");
    $display("cordic: %0d requests, %0d results, %0d clocks simulated", issued, completed, clocks);
    $fflush();
    $system("date +'cordic: wall clock at end %T'");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
