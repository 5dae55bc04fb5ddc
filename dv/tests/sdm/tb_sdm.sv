// imb_sdm unit testbench
`timescale 1ns / 1ps

module tb_sdm;
  import imb_pkg::*;
  import imb_reg_pkg::*;

  localparam int unsigned F_MARGIN = 16;
  localparam int unsigned MISS_CLOCKS = 16;
  localparam int unsigned FLAG_SETTLE = 12;
  localparam int unsigned LEVEL_CHECK_AT = 25;
  localparam int unsigned RUN_MAX = 2047;
  localparam longint MAX_CLOCKS = 600000;

  // clock, reset, carrier
  logic clk;
  logic rst_n;
  sdm_cfg_t cfg;
  logic apex = 1'b0;
  cnt_t to_apex = '0;
  logic gates_off;
  logic norm_valid;
  q_t [N_CH-1:0] norm_in;

  // pins and their synchronized copies
  logic sd_clk_pin;
  logic [N_CH-1:0] sd_data_pin;
  logic sd_clk_s;
  logic [N_CH-1:0] sd_data_s;

  // unit outputs
  logic sd_clk_out;
  logic frame_valid;
  frame_t frame;
  logic ofs_wr;
  logic [3:0] ofs_ch;
  q_t ofs_val;
  logic [N_CH-1:0] sat;
  logic [N_CH-1:0] stuck;
  logic clk_missing;
  sdm_stat_t stat;
  sdm_evt_t evt;

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  imb_cdc_sync #(
      .WIDTH(N_CH + 1)
  ) u_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    ({sd_clk_pin, sd_data_pin}),
      .o_q    ({sd_clk_s, sd_data_s})
  );

  tb_sdm_modulator u_mod (
      .i_mclk   (sd_clk_out),
      .o_sd_clk (sd_clk_pin),
      .o_sd_data(sd_data_pin)
  );

  imb_sdm u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_sd_clk_s   (sd_clk_s),
      .i_sd_data_s  (sd_data_s),
      .o_sd_clk     (sd_clk_out),
      .i_apex       (apex),
      .i_to_apex    (to_apex),
      .o_frame_valid(frame_valid),
      .o_frame      (frame),
      .i_gates_off  (gates_off),
      .i_norm_valid (norm_valid),
      .i_norm       (norm_in),
      .o_ofs_wr     (ofs_wr),
      .o_ofs_ch     (ofs_ch),
      .o_ofs_val    (ofs_val),
      .o_sat        (sat),
      .o_stuck      (stuck),
      .o_clk_missing(clk_missing),
      .o_stat       (stat),
      .o_evt        (evt)
  );

  // test state

  string case_name;
  int unsigned seed;
  int errors;
  longint cyc = 0;
  realtime wall_start;

  int unsigned t_half_base;
  int unsigned t_half_wobble;
  longint next_apex = 500;
  longint apex_clk[$];

  // window jobs, one per apex the unit was armed for
  typedef struct {
    longint apex;
    longint due;
    int unsigned osr;
    norm_t norm;
    real apex_ns;
  } job_t;
  job_t jobs[$];

  typedef struct {
    longint due;
    logic [N_CH-1:0] level;
  } level_job_t;
  level_job_t level_jobs[$];

  // captured bits as the reference sees them
  longint cap_clk[$];
  logic [N_CH-1:0] cap_bits[$];
  int unsigned cap_space[$];
  int cap_search;

  // reference state
  bit ref_seen;
  norm_t ref_norm;
  logic ref_prev_clk;
  int unsigned ref_gap;
  int unsigned ref_space;
  logic [N_CH-1:0] ref_prev_bit;
  int unsigned ref_run[N_CH];
  logic [N_CH-1:0] ref_sat_run;
  logic [N_CH-1:0] ref_stuck;
  longint ref_flag_change[N_CH];
  longint ref_release;
  bit rst_prev = 1'b1;
  int unsigned ref_queue;
  int lost_bits;

  // results
  int frames_seen;
  int frames_checked;
  int drops_expected;
  int frames_expected;
  int frames_since_reset;
  int drops_since_reset;
  logic [SDM_RUN_W-1:0] sat_run_prev;
  logic [SDM_STUCK_W-1:0] stuck_limit_prev;
  int spacing_hist[8];
  int flag_checks;
  int level_checks;
  int missing_clocks;
  int evt_count_sat;
  int evt_count_stuck;
  int evt_count_missing;
  int evt_count_drop;
  int evt_count_ofs_done;
  int evt_count_ofs_abort;
  real norm_err_max;
  real last_norm[N_CH];
  bit have_last_norm;
  real step_max;
  bit check_accuracy;
  bit check_steps;
  logic [N_CH-1:0] dc_channels;

  // auto offset bookkeeping
  longint norm_pulse_clk[$];
  q_t norm_pulse_val[$];
  longint ofs_wr_clk[$];
  logic [3:0] ofs_wr_ch[$];
  q_t ofs_wr_val[$];
  bit feed_norm;

  // sinc3 kernels by OSR, built from three boxcars
  typedef longint kernel_t[];
  kernel_t kernels[int];

  // helpers

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cyc, msg);
    if (errors > 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic norm_t norm_of(int unsigned osr);
    longint cube;
    longint mant;
    norm_t  word;
    cube = longint'(osr) * osr * osr;
    word = '0;
    word.osr = OSR_W'(osr);
    for (int shift = 0; shift < 32; shift++) begin
      mant = ((longint'(1) << (20 + shift)) + cube / 2) / cube;
      if (mant >= (1 << 16)) begin
        word.shift = NORM_SHIFT_W'(shift);
        word.mant  = NORM_MANT_W'(mant);
        break;
      end
    end
    return word;
  endfunction

  // the engine's normalise step: round half up at the shift
  function automatic longint normalise(longint raw, norm_t word);
    longint product;
    product = raw * longint'(word.mant);
    if (word.shift == 0) return product;
    return (product + (longint'(1) << (word.shift - 1))) >>> word.shift;
  endfunction

  function automatic void build_kernel(int unsigned osr);
    longint box2  [];
    longint kernel[];
    if (kernels.exists(osr)) return;
    box2 = new[2 * osr - 1];
    foreach (box2[i]) box2[i] = 0;
    for (int i = 0; i < osr; i++) for (int j = 0; j < osr; j++) box2[i+j] += 1;
    kernel = new[3 * osr];
    foreach (kernel[i]) kernel[i] = 0;
    for (int i = 0; i < 2 * osr - 1; i++) for (int j = 0; j < osr; j++) kernel[i+j+1] += box2[i];
    kernels[osr] = kernel;
  endfunction

  function automatic real input_at(int ch, real t_ns);
    return u_mod.dc[ch] +
        u_mod.amp[ch] * $sin(6.283185307179586 * u_mod.freq_hz * t_ns * 1.0e-9 + u_mod.phase[ch]);
  endfunction

  function automatic real abs_real(real v);
    return (v < 0.0) ? -v : v;
  endfunction

  function automatic bit osr_valid(int unsigned osr);
    return osr >= SDM_OSR_MIN && osr <= SDM_OSR_MAX;
  endfunction

  // carrier as imb_pwm drives it: the next apex is known a tick ahead

  function automatic int unsigned next_half();
    int wobble;
    if (t_half_wobble == 0) return t_half_base;
    wobble = int'($urandom % (2 * t_half_wobble + 1)) - int'(t_half_wobble);
    return int'(t_half_base) + wobble;
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc + 1 == next_apex) begin
      apex <= 1'b1;
      to_apex <= '0;
      next_apex <= next_apex + next_half();
    end else begin
      apex <= 1'b0;
      to_apex <= cnt_t'(next_apex - (cyc + 1));
    end
    if (cyc > MAX_CLOCKS) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d clocks", cyc);
    end
  end

  // normalised values as the engines return them
  always @(posedge clk) begin
    if (feed_norm && ($urandom % 6 == 0)) begin
      norm_valid <= 1'b1;
      for (int ch = 0; ch < N_CH; ch++) begin
        norm_in[ch] <= q_t'(int'($urandom % 32'h0080_0000) - 32'sh0040_0000);
      end
    end else begin
      norm_valid <= 1'b0;
    end
  end

  // reference model and checks, one pass per clock

  task automatic ref_reset();
    ref_seen = 1'b0;
    ref_release = cyc + 1;
    ref_queue = 0;
    ref_norm = SDM_NORM_RESET;
    ref_gap = 0;
    ref_space = 7;
    ref_prev_bit = '0;
    ref_sat_run = '0;
    ref_stuck = '0;
    for (int ch = 0; ch < N_CH; ch++) begin
      ref_run[ch] = 0;
      ref_flag_change[ch] = cyc;
    end
    jobs.delete();
    level_jobs.delete();
    frames_since_reset = 0;
    drops_since_reset  = 0;
  endtask

  task automatic ref_capture(logic [N_CH-1:0] word);
    int unsigned run_limit;
    int unsigned stuck_limit;
    logic now_sat;
    logic now_stuck;
    bit pop;
    bit lost;

    // the decimator queue: two entries, read every fourth clock after reset
    pop  = ((cyc - ref_release) % 4 == 3) && ref_queue > 0;
    lost = ref_queue == 2 && !pop;
    if (lost) begin
      lost_bits++;
      cap_space[$] = 0;
    end
    cap_clk.push_back(cyc);
    cap_bits.push_back(word);
    cap_space.push_back(lost ? 0 : ref_space);
    spacing_hist[ref_space]++;
    if (lost) return;
    run_limit   = cfg.sat_run;
    stuck_limit = cfg.stuck_limit;
    for (int ch = 0; ch < N_CH; ch++) begin
      if (word[ch] != ref_prev_bit[ch]) ref_run[ch] = 1;
      else if (ref_run[ch] < RUN_MAX) ref_run[ch]++;
      ref_prev_bit[ch] = word[ch];
      now_sat = (run_limit != 0) && (ref_run[ch] > run_limit);
      now_stuck = (stuck_limit != 0) && (ref_run[ch] > stuck_limit);
      if (now_sat != ref_sat_run[ch] || now_stuck != ref_stuck[ch]) ref_flag_change[ch] = cyc;
      ref_sat_run[ch] = now_sat;
      ref_stuck[ch]   = now_stuck;
    end
  endtask

  task automatic evaluate_job(job_t job);
    int first;
    int unsigned count;
    bit valid;
    longint expected[N_CH];
    longint raw;
    logic [N_CH-1:0] level;
    longint threshold;
    longint cube;
    real value;
    real x;
    real tol;

    build_kernel(job.osr);
    count = 3 * job.osr;
    first = -1;
    for (int i = cap_search; i < cap_clk.size(); i++) begin
      if (cap_clk[i] >= job.apex - 6 * longint'(job.osr)) begin
        first = i;
        break;
      end
    end
    valid = (first >= 0) && (first + count <= cap_clk.size());
    if (valid) begin
      cap_search = first;
      for (int n = 0; n < count; n++) begin
        if (cap_space[first+n] < 3 || cap_space[first+n] > 5) valid = 0;
      end
      if (valid && cap_clk[first+count-1] > job.apex + 6 * longint'(job.osr) + 2) begin
        fail($sformatf(
             "stimulus: last bit of apex %0d window at +%0d",
             job.apex,
             cap_clk[first+count-1] - job.apex
             ));
      end
    end

    if (!valid) begin
      drops_expected++;
      drops_since_reset++;
      if (frame_valid) fail($sformatf("frame for apex %0d should have been dropped", job.apex));
      return;
    end

    frames_expected++;
    frames_since_reset++;
    if (!frame_valid) begin
      fail($sformatf("no frame for apex %0d at +%0d", job.apex, cyc - job.apex));
      return;
    end

    for (int ch = 0; ch < N_CH; ch++) begin
      expected[ch] = 0;
      for (int n = 0; n < count; n++) begin
        if (cap_bits[first+n][ch]) expected[ch] += kernels[job.osr][n];
        else expected[ch] -= kernels[job.osr][n];
      end
      raw = longint'(frame.raw[ch]);
      if (raw != expected[ch]) begin
        fail(
            $sformatf(
            "apex %0d osr %0d ch %0d raw %0d expected %0d", job.apex, job.osr, ch, raw, expected[ch]
            ));
      end
    end
    if (frame.norm != job.norm) begin
      fail($sformatf("apex %0d norm %h expected %h", job.apex, frame.norm, job.norm));
    end
    frames_checked++;

    // normalised value against the analog input at the apex
    tol = 10.0 / (real'(job.osr) * real'(job.osr)) + 2.0e-4;
    for (int ch = 0; ch < N_CH; ch++) begin
      value = real'(normalise(expected[ch], job.norm)) / real'(1 << 20);
      x = input_at(ch, job.apex_ns);
      if (check_accuracy && u_mod.stuck_mask[ch] == 1'b0 && x > -0.9 && x < 0.9) begin
        if (abs_real(value - x) > norm_err_max) norm_err_max = abs_real(value - x);
        if (abs_real(value - x) > tol) begin
          fail($sformatf("apex %0d ch %0d normalised %f input %f", job.apex, ch, value, x));
        end
      end
      if (check_steps && dc_channels[ch] && have_last_norm) begin
        if (abs_real(value - last_norm[ch]) > step_max) step_max = abs_real(value - last_norm[ch]);
        if (abs_real(value - last_norm[ch]) > 0.01) begin
          fail($sformatf("apex %0d ch %0d step %f to %f", job.apex, ch, last_norm[ch], value));
        end
      end
      last_norm[ch] = value;
    end
    have_last_norm = 1'b1;

    // level flags follow each frame
    cube = longint'(job.osr) ** 3;
    threshold = (cube * longint'(cfg.sat_level)) >>> 8;
    for (int ch = 0; ch < N_CH; ch++) begin
      level[ch] = (cfg.sat_level != 0) && (expected[ch] > threshold || expected[ch] < -threshold);
    end
    level_jobs.push_back('{due: cyc + LEVEL_CHECK_AT, level: level});
  endtask

  always @(posedge clk) rst_prev <= rst_n;

  always @(posedge clk) begin
    logic fall;
    logic edge_seen;
    if (!rst_n) begin
      // from the second reset clock on every strobe is low
      if (!rst_prev && (frame_valid || ofs_wr || evt != '0)) fail("strobe during reset");
      ref_reset();
      ref_prev_clk = 1'b0;
    end else begin
      // return-clock edges
      fall = ref_prev_clk && !sd_clk_s;
      edge_seen = ref_prev_clk != sd_clk_s;
      ref_prev_clk = sd_clk_s;

      // missing clock, exact to the clock
      if (clk_missing != (ref_gap >= MISS_CLOCKS)) begin
        fail($sformatf("clk_missing %0b with gap %0d", clk_missing, ref_gap));
      end
      if (clk_missing) missing_clocks++;
      if (edge_seen) ref_gap = 0;
      else if (ref_gap < MISS_CLOCKS) ref_gap++;

      if (fall) begin
        ref_capture(sd_data_s);
        ref_space = 1;
      end else if (ref_space < 7) begin
        ref_space++;
      end
      if ((cyc - ref_release) % 4 == 3 && ref_queue > 0) ref_queue--;
      if (fall && ref_queue < 2) ref_queue++;

      // apex: queue the window and latch the norm word
      if (apex) begin
        if (ref_seen) begin
          jobs.push_back('{apex: cyc, due: cyc + 6 * longint'(ref_norm.osr) + F_MARGIN,
                         osr: ref_norm.osr, norm: ref_norm, apex_ns: $realtime});
        end
        ref_seen = 1'b1;
        if (osr_valid(cfg.norm.osr)) ref_norm = cfg.norm;
      end

      // frame strobe
      if (jobs.size() > 0 && jobs[0].due == cyc) begin
        evaluate_job(jobs.pop_front());
      end else if (frame_valid) begin
        fail("unexpected frame strobe");
      end
      if (frame_valid) frames_seen++;

      // level flags
      if (level_jobs.size() > 0 && level_jobs[0].due == cyc) begin
        if (stat.sat_level != level_jobs[0].level) begin
          fail($sformatf("sat_level %03h expected %03h", stat.sat_level, level_jobs[0].level));
        end
        level_checks++;
        void'(level_jobs.pop_front());
      end

      // run-length flags once the reference has been steady
      if (cfg.sat_run != sat_run_prev || cfg.stuck_limit != stuck_limit_prev) begin
        for (int ch = 0; ch < N_CH; ch++) ref_flag_change[ch] = cyc;
      end
      sat_run_prev = cfg.sat_run;
      stuck_limit_prev = cfg.stuck_limit;
      for (int ch = 0; ch < N_CH; ch++) begin
        if (cyc - ref_flag_change[ch] >= FLAG_SETTLE) begin
          flag_checks++;
          if (stat.sat_run[ch] != ref_sat_run[ch] || stuck[ch] != ref_stuck[ch]) begin
            fail($sformatf(
                 "ch %0d sat_run %0b stuck %0b expected %0b %0b",
                 ch,
                 stat.sat_run[ch],
                 stuck[ch],
                 ref_sat_run[ch],
                 ref_stuck[ch]
                 ));
          end
        end
      end
      if (sat != (stat.sat_run | stat.sat_level)) fail("o_sat is not the OR of its parts");
      if (stat.stuck != stuck || stat.clk_missing != clk_missing)
        fail("status differs from outputs");

      // events and offset writes
      evt_count_sat += evt.sat;
      evt_count_stuck += evt.stuck;
      evt_count_missing += evt.clk_missing;
      evt_count_drop += evt.frame_drop;
      evt_count_ofs_done += evt.ofs_done;
      evt_count_ofs_abort += evt.ofs_abort;
      if (norm_valid) begin
        norm_pulse_clk.push_back(cyc);
        norm_pulse_val.push_back(norm_in[cfg.ofs_ch]);
      end
      if (ofs_wr) begin
        ofs_wr_clk.push_back(cyc);
        ofs_wr_ch.push_back(ofs_ch);
        ofs_wr_val.push_back(ofs_val);
      end
    end
  end

  // stimulus tasks

  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int n);
    rst_n <= 1'b0;
    wait_clocks(n);
    rst_n <= 1'b1;
  endtask

  // run until a number of window jobs have been judged
  task automatic run_jobs(int n);
    int target;
    target = frames_expected + drops_expected + n;
    while (frames_expected + drops_expected < target) @(posedge clk);
  endtask

  task automatic wait_apex();
    @(posedge clk);
    while (!apex) @(posedge clk);
  endtask

  task automatic set_inputs_sine(real amplitude);
    for (int ch = 0; ch < N_CH; ch++) begin
      u_mod.dc[ch] = 0.05 * (ch - 6) / 6.0;
      u_mod.amp[ch] = amplitude;
      u_mod.phase[ch] = 6.283185307179586 * ch / N_CH;
    end
  endtask

  task automatic set_inputs_dc();
    for (int ch = 0; ch < N_CH; ch++) begin
      u_mod.dc[ch]  = -0.8 + 1.6 * ch / (N_CH - 1);
      u_mod.amp[ch] = 0.0;
    end
    dc_channels = '1;
  endtask

  task automatic set_osr(int unsigned osr);
    cfg.norm <= norm_of(osr);
  endtask

  // cases

  task automatic case_osr();
    int unsigned osr;
    if (!$value$plusargs("osr=%d", osr)) osr = 128;
    $display("[sdm] osr %0d, sine inputs", osr);
    set_inputs_sine(0.7);
    set_osr(osr);
    check_accuracy = 1'b1;
    run_jobs(8);
    if (frames_checked < 7) fail($sformatf("only %0d frames checked", frames_checked));
    $display("[sdm] osr %0d: %0d frames, worst normalised error %f", osr, frames_checked,
             norm_err_max);
  endtask

  task automatic case_osr_change();
    $display("[sdm] osr change 32 -> 256 -> 32 with dc inputs");
    set_inputs_dc();
    set_osr(32);
    check_accuracy = 1'b1;
    check_steps = 1'b1;
    run_jobs(5);
    $display("[sdm] osr 256 written mid-tick");
    wait_clocks(1000);
    set_osr(256);
    run_jobs(5);
    $display("[sdm] osr 32 written mid-tick");
    wait_clocks(700);
    set_osr(32);
    run_jobs(5);
    $display("[sdm] osr 33 written in the apex clock");
    wait_clocks(10);
    while (next_apex != cyc + 1) @(posedge clk);
    set_osr(33);
    run_jobs(4);
    $display("[sdm] osr 300 rejected");
    cfg.norm <= '{shift: 5'd11, mant: 18'd65536, osr: 9'd300};
    run_jobs(3);
    if (!stat.norm_err) fail("norm_err not set for osr 300");
    set_osr(255);
    run_jobs(4);
    if (stat.norm_err) fail("norm_err still set");
    $display("[sdm] largest step between frames %f", step_max);
  endtask

  task automatic case_apex_sync();
    $display("[sdm] osr 256, half period 3300 moving by up to 3 clocks");
    t_half_base   = 3300;
    t_half_wobble = 3;
    set_inputs_sine(0.6);
    set_osr(256);
    check_accuracy = 1'b1;
    run_jobs(12);
    $display("[sdm] osr 200 with the half period still moving");
    set_osr(200);
    run_jobs(6);
  endtask

  task automatic case_clk_stop();
    int missing_before;
    $display("[sdm] osr 64, return clock stops mid-window");
    set_inputs_sine(0.5);
    set_osr(64);
    run_jobs(4);
    while (jobs.size() == 0 || cyc < jobs[0].due - 100) @(posedge clk);
    u_mod.stopped = 1'b1;
    $display("[sdm] clock stopped");
    wait_clocks(7000);
    if (missing_clocks < 6000)
      fail($sformatf("clk_missing high for only %0d clocks", missing_clocks));
    missing_before = drops_expected;
    u_mod.stopped  = 1'b0;
    $display("[sdm] clock back");
    run_jobs(5);
    if (drops_expected < 2) fail("expected dropped frames while stopped");
    if (evt_count_missing != 1) fail($sformatf("%0d clk_missing events", evt_count_missing));
    $display("[sdm] short stop of 20 clocks");
    while (jobs.size() == 0 || cyc < jobs[0].due - 300) @(posedge clk);
    u_mod.stopped = 1'b1;
    wait_clocks(20);
    u_mod.stopped = 1'b0;
    run_jobs(4);
    if (evt_count_missing != 2) fail($sformatf("%0d clk_missing events", evt_count_missing));
  endtask

  task automatic case_stuck();
    $display("[sdm] stuck lines, stuck limit 300 bits");
    set_inputs_sine(0.5);
    set_osr(64);
    cfg.stuck_limit <= 10'd300;
    run_jobs(3);
    $display("[sdm] ch 4 stuck high, ch 9 stuck low");
    u_mod.stuck_value = 12'b0000_0001_0000;
    u_mod.stuck_mask  = 12'b0010_0001_0000;
    run_jobs(4);
    if (stuck != 12'b0010_0001_0000) fail($sformatf("stuck %03h", stuck));
    if (!sat[4] || !sat[9]) fail("stuck lines not flagged as saturated");
    $display("[sdm] ch 4 released");
    u_mod.stuck_mask = 12'b0010_0000_0000;
    run_jobs(3);
    if (stuck != 12'b0010_0000_0000) fail($sformatf("stuck %03h after release", stuck));
    $display("[sdm] stuck limit 0 disables the flag");
    cfg.stuck_limit <= '0;
    run_jobs(2);
    if (stuck != '0) fail("stuck flag with limit 0");
    if (evt_count_stuck < 2) fail($sformatf("%0d stuck events", evt_count_stuck));
  endtask

  task automatic case_sat();
    $display("[sdm] near and beyond full scale");
    set_inputs_sine(0.3);
    u_mod.dc[2]  = 0.97;
    u_mod.amp[2] = 0.0;
    u_mod.dc[6]  = 0.0;
    u_mod.amp[6] = 1.0;
    u_mod.dc[7]  = -1.2;
    u_mod.amp[7] = 0.0;
    set_osr(128);
    run_jobs(6);
    if (!stat.sat_level[7] || !stat.sat_level[2]) fail("level flag missing on ch 2 or 7");
    if (stat.sat_level[0]) fail("level flag on ch 0");
    $display("[sdm] run limit 20, level 128");
    cfg.sat_run   <= 8'd20;
    cfg.sat_level <= 8'd128;
    run_jobs(6);
    $display("[sdm] flags disabled");
    cfg.sat_run   <= '0;
    cfg.sat_level <= '0;
    run_jobs(3);
    if (sat != '0) fail("saturation flag with limits 0");
    if (evt_count_sat < 2) fail($sformatf("%0d saturation events", evt_count_sat));
  endtask

  task automatic case_jitter();
    $display("[sdm] return edges land on a sampling edge, osr 32");
    u_mod.fwd_delay = 18.0;
    u_mod.ret_delay = 19.5 + 0.0137;
    u_mod.jitter = 1.2;
    set_inputs_sine(0.8);
    set_osr(32);
    check_accuracy = 1'b1;
    run_jobs(10);
    $display("[sdm] osr 256");
    set_osr(256);
    run_jobs(6);
    $display("[sdm] bit spacing 3/4/5 clocks: %0d/%0d/%0d", spacing_hist[3], spacing_hist[4],
             spacing_hist[5]);
    if (spacing_hist[3] == 0 || spacing_hist[5] == 0)
      fail("jitter did not produce 3- and 5-clock bits");
  endtask

  // one auto-offset run: start, feed, and check the write
  task automatic offset_run(int unsigned ch, int unsigned n, string abort_on, output bit wrote);
    longint start_clk;
    int first;
    int unsigned wrote_before;
    longint sum;
    longint mean;
    longint last_clk;
    int unsigned samples;
    wrote_before = ofs_wr_clk.size();
    @(posedge clk);
    cfg.ofs_ch <= 4'(ch);
    cfg.ofs_n <= 4'(n);
    cfg.ofs_start <= 1'b1;
    @(posedge clk);
    start_clk = cyc;
    feed_norm = 1'b1;
    if (abort_on == "gates") begin
      wait_clocks(60);
      gates_off <= 1'b0;
      wait_clocks(200);
      gates_off <= 1'b1;
    end else if (abort_on == "channel") begin
      wait_clocks(60);
      cfg.ofs_ch <= 4'(ch + 1);
      wait_clocks(200);
    end else if (abort_on == "write_clock") begin
      // change the control word in exactly the clock of the write
      samples = 0;
      forever begin
        @(posedge clk);
        if (norm_valid && cyc > start_clk) samples++;
        if (samples == (1 << n)) break;
      end
      last_clk = cyc;
      while (cyc < last_clk + n + 1) @(posedge clk);
      cfg.ofs_ch <= 4'(ch + 2);
      cfg.ofs_start <= 1'b0;
      wait_clocks(4);
    end else begin
      while (ofs_wr_clk.size() == wrote_before && cyc < start_clk + 40 * (1 << n) + 200)
      @(posedge clk);
      wait_clocks(4);
    end
    feed_norm = 1'b0;
    wait_clocks(4);
    cfg.ofs_start <= 1'b0;
    wait_clocks(2);

    wrote = (ofs_wr_clk.size() != wrote_before);
    if (abort_on == "gates" || abort_on == "channel") begin
      if (wrote) fail($sformatf("offset written after %s abort", abort_on));
      if (!stat.ofs_abort || stat.ofs_done) fail("abort status not shown");
      return;
    end
    if (ofs_wr_clk.size() != wrote_before + 1) begin
      fail($sformatf("%0d offset writes", ofs_wr_clk.size() - wrote_before));
      return;
    end

    // reference mean of the first 2^N samples after the start clock
    sum = 0;
    samples = 0;
    foreach (norm_pulse_clk[i]) begin
      if (norm_pulse_clk[i] > start_clk && samples < (1 << n)) begin
        sum += longint'(norm_pulse_val[i]);
        samples++;
        last_clk = norm_pulse_clk[i];
      end
    end
    mean = (n == 0) ? sum : (sum + (longint'(1) << (n - 1))) >>> n;
    if (ofs_wr_ch[$] != 4'(ch))
      fail($sformatf("offset channel %0d expected %0d", ofs_wr_ch[$], ch));
    if (longint'(ofs_wr_val[$]) != mean)
      fail($sformatf("offset %0d expected %0d", ofs_wr_val[$], mean));
    if (ofs_wr_clk[$] != last_clk + n + 2) begin
      fail($sformatf("offset write %0d clocks after the last sample", ofs_wr_clk[$] - last_clk));
    end
    if (!stat.ofs_done || stat.ofs_abort) fail("done status not shown");
    $display("[sdm] offset ch %0d n %0d: %0d (%0d samples)", ch, n, mean, samples);
  endtask

  task automatic case_glitch();
    $display("[sdm] osr 48, glitches on the returned clock");
    set_inputs_sine(0.5);
    set_osr(48);
    run_jobs(3);
    for (int k = 0; k < 4; k++) begin
      while (jobs.size() == 0 || cyc < jobs[0].due - 100 - 60 * k) @(posedge clk);
      @(negedge sd_clk_pin);
      if (k % 2 == 0) begin
        // swallow the next high phase
        #5.0;
        u_mod.glitch_level = 1'b0;
        u_mod.glitch_width = 48.0;
      end else begin
        // a short high pulse inside the low phase
        #(5.0 + real'($urandom % 15000) / 1000.0);
        u_mod.glitch_level = 1'b1;
        u_mod.glitch_width = 6.0;
      end
      u_mod.glitch_req = 1'b1;
      run_jobs(2);
    end
    if (drops_expected < 2)
      fail($sformatf("%0d windows dropped for 2 swallowed cycles", drops_expected));
    $display("[sdm] %0d windows dropped, bit spacing 3/4/5/other: %0d/%0d/%0d/%0d", drops_expected,
             spacing_hist[3], spacing_hist[4], spacing_hist[5],
             spacing_hist[2] + spacing_hist[6] + spacing_hist[7]);
    $display("[sdm] return clock at 37.5 ns for 400 ns fills the queue");
    while (jobs.size() == 0 || cyc < jobs[0].due - 200) @(posedge clk);
    u_mod.free_run = 1'b1;
    #400;
    u_mod.free_run = 1'b0;
    run_jobs(4);
    if (lost_bits == 0) fail("queue never overflowed");
    if (evt_count_missing != 0) fail("clk_missing raised by glitches");
    $display("[sdm] %0d bits lost at the full queue", lost_bits);
  endtask

  task automatic case_offset();
    bit wrote;
    $display("[sdm] auto offset with the gates off");
    set_inputs_sine(0.2);
    set_osr(64);
    gates_off <= 1'b1;
    run_jobs(2);
    offset_run(3, 4, "", wrote);
    offset_run(7, 0, "", wrote);
    offset_run(10, 6, "", wrote);
    $display("[sdm] gates on mid-average");
    offset_run(2, 5, "gates", wrote);
    $display("[sdm] channel change mid-average");
    offset_run(5, 5, "channel", wrote);
    $display("[sdm] control word rewritten in the write clock");
    offset_run(8, 3, "write_clock", wrote);
    if (!wrote) fail("write lost when the control word changed in its clock");
    $display("[sdm] start with the gates on");
    gates_off <= 1'b0;
    @(posedge clk);
    cfg.ofs_ch <= 4'd1;
    cfg.ofs_start <= 1'b1;
    wait_clocks(3);
    if (!stat.ofs_abort || stat.ofs_busy) fail("start with gates on not refused");
    cfg.ofs_start <= 1'b0;
    gates_off <= 1'b1;
    $display("[sdm] spare channel refused");
    wait_clocks(2);
    cfg.ofs_ch <= 4'd11;
    cfg.ofs_start <= 1'b1;
    wait_clocks(3);
    if (!stat.ofs_abort || stat.ofs_busy) fail("spare channel not refused");
    cfg.ofs_start <= 1'b0;
    wait_clocks(2);
    if (evt_count_ofs_done != 4) fail($sformatf("%0d done events", evt_count_ofs_done));
    if (evt_count_ofs_abort != 4) fail($sformatf("%0d abort events", evt_count_ofs_abort));
  endtask

  task automatic case_reset();
    bit wrote;
    $display("[sdm] resets in mid-traffic");
    set_inputs_sine(0.6);
    set_osr(96);
    gates_off <= 1'b1;
    run_jobs(3);
    for (int k = 0; k < 3; k++) begin
      int len;
      len = (k == 0) ? 1 : (k == 1) ? 3 : 40;
      while (jobs.size() == 0 || cyc < jobs[0].due - 200 - 150 * k) @(posedge clk);
      $display("[sdm] reset of %0d clocks inside a window", len);
      cfg.ofs_ch <= 4'd6;
      cfg.ofs_n <= 4'd2;
      cfg.ofs_start <= 1'b1;
      feed_norm = 1'b1;
      do_reset(len);
      // first clock after reset: new osr and a still-set start bit
      set_osr((k == 1) ? 48 : 96);
      wait_clocks(2);
      if (!stat.ofs_busy) fail("start bit held through reset did not start a run");
      wait_clocks(200);
      feed_norm = 1'b0;
      cfg.ofs_start <= 1'b0;
      run_jobs(3);
    end
    if (stat.frame_count == 0) fail("no frames after reset");
  endtask

  // main

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "osr";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wall_start = $realtime;
    errors = 0;
    cap_search = 0;
    t_half_base = 3200;
    t_half_wobble = 0;
    feed_norm = 1'b0;
    norm_valid = 1'b0;
    norm_in = '0;
    gates_off = 1'b1;
    check_accuracy = 1'b0;
    check_steps = 1'b0;
    dc_channels = '0;
    have_last_norm = 1'b0;
    norm_err_max = 0.0;
    step_max = 0.0;
    cfg = sdm_cfg_t'(SDM_CFG_RESET);
    u_mod.ret_delay = 10.0 + real'($urandom % 30000) / 1000.0;
    rst_n = 1'b0;
    $display("[sdm] case %s seed %0d return delay %0.3f ns", case_name, seed, u_mod.ret_delay);
    wait_clocks(8);
    rst_n <= 1'b1;
    wait_clocks(1);
    if (stat != '0) fail($sformatf("status after reset %h", stat));

    case (case_name)
      "osr": case_osr();
      "osr_change": case_osr_change();
      "apex_sync": case_apex_sync();
      "clk_stop": case_clk_stop();
      "stuck": case_stuck();
      "sat": case_sat();
      "jitter": case_jitter();
      "offset": case_offset();
      "glitch": case_glitch();
      "reset": case_reset();
      default: fail($sformatf("unknown case %s", case_name));
    endcase

    // end between strobes so every count is settled
    wait_clocks(40);
    if (stat.frame_count != 16'(frames_since_reset)) begin
      fail($sformatf("frame count %0d expected %0d", stat.frame_count, frames_since_reset));
    end
    if (stat.drop_count != 16'(drops_since_reset)) begin
      fail($sformatf("drop count %0d expected %0d", stat.drop_count, drops_since_reset));
    end
    if (frames_seen != frames_checked) fail("strobes seen differ from strobes checked");
    if (flag_checks == 0 || level_checks == 0) fail("flag checks did not run");

    $display("[sdm] %0d frames checked, %0d dropped, %0d level checks, %0d flag checks",
             frames_checked, drops_expected, level_checks, flag_checks);
    $display("[sdm] %0d clocks simulated", cyc);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
