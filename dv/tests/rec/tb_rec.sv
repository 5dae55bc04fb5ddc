// Fault recorder testbench
module tb_rec;
  import imb_pkg::*;
  import imb_reg_pkg::*;

  localparam int unsigned MAX_CLOCKS = 4_000_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned TICK = 24;
  localparam int unsigned STATUS_REC_TRIGGER = 19;
  localparam int unsigned STATUS_REC_DONE = 20;

  // clock, reset and stimulus
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic apex = 1'b0;
  logic fault_evt = 1'b0;
  sup_state_e sup_state = SUP_NORMAL;
  obs_t obs;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  rec_cfg_t rec_cfg;
  rec_stat_t rec_stat;
  logic rec_start;
  logic rec_stop;
  logic rec_rd;
  logic [REC_IDX_W-1:0] rec_index;
  logic rec_busy;
  logic [REC_DATA_W-1:0] rec_data;
  logic rec_trigger_evt;
  logic rec_done_evt;
  evt_t evt;

  glb_cfg_t glb_cfg;
  seq_cfg_t seq_cfg;
  sdm_cfg_t sdm_cfg;
  pwm_cfg_t pwm_cfg;
  sync_coef_t sync_coef;
  cc_coef_t cc_coef;
  mod_coef_t mod_coef;
  prot_cfg_t prot_cfg;
  outer_cfg_t outer_cfg;
  outer_coef_t outer_coef;
  logic irq;

  always #5 clk = ~clk;

  regs_apb_host u_host (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  always_comb begin
    evt = '0;
    evt.rec_trigger = rec_trigger_evt;
    evt.rec_done = rec_done_evt;
  end

  imb_regs u_regs (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .i_apex      (apex),
      .o_glb_cfg   (glb_cfg),
      .i_glb_stat  ('0),
      .o_seq_cfg   (seq_cfg),
      .i_seq_stat  ('0),
      .o_sdm_cfg   (sdm_cfg),
      .i_sdm_stat  ('0),
      .o_pwm_cfg   (pwm_cfg),
      .i_pwm_stat  ('0),
      .o_sync_coef (sync_coef),
      .o_cc_coef   (cc_coef),
      .o_mod_coef  (mod_coef),
      .o_prot_cfg  (prot_cfg),
      .i_prot_stat ('0),
      .o_outer_cfg (outer_cfg),
      .i_outer_stat('0),
      .o_outer_coef(outer_coef),
      .o_rec_cfg   (rec_cfg),
      .o_rec_start (rec_start),
      .o_rec_stop  (rec_stop),
      .i_rec_stat  (rec_stat),
      .o_rec_rd    (rec_rd),
      .o_rec_index (rec_index),
      .i_rec_busy  (rec_busy),
      .i_rec_data  (rec_data),
      .i_ofs_wr    (1'b0),
      .i_ofs_ch    ('0),
      .i_ofs_val   ('0),
      .i_evt       (evt),
      .o_irq       (irq)
  );

  imb_rec u_rec (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (rec_cfg),
      .i_start      (rec_start),
      .i_stop       (rec_stop),
      .i_apex       (apex),
      .i_fault_evt  (fault_evt),
      .i_sup_state  (sup_state),
      .i_obs        (obs),
      .i_rd         (rec_rd),
      .i_rd_index   (rec_index),
      .o_busy       (rec_busy),
      .o_rd_data    (rec_data),
      .o_stat       (rec_stat),
      .o_trigger_evt(rec_trigger_evt),
      .o_done_evt   (rec_done_evt)
  );

  // expected recorder state, stepped from the register guide
  rec_state_e m_state;
  int m_next;
  bit m_wrapped;
  int m_trig_index;
  int m_oldest;
  bit m_trig_seen;
  bit m_sup_normal;
  bit m_arm;
  bit [2:0] m_trig_en;
  logic [REC_SLOTS-1:0][REC_SEL_W-1:0] m_select;
  int m_pre;
  int m_index;
  bit m_start_pulse;
  bit m_stop_pulse;
  bit m_trigger_pulse;
  logic [63:0] m_ring[REC_DEPTH];
  bit m_written[REC_DEPTH];
  int m_trig_pos;
  int m_records;
  int m_triggers;
  int m_dones;

  // expected response of the transfer in flight
  bit t_sampled;
  bit t_wait;
  bit t_hold;
  bit hold_now;
  int t_expect;
  bit t_check;
  logic [31:0] t_data;
  int t_waits;
  int t_collisions = 0;

  int unsigned errors = 0;
  int unsigned clocks = 0;
  int unsigned reads_checked = 0;

  task automatic report(input string what);
    errors++;
    $display("[rec] ERROR at clock %0d: %s", clocks, what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  function automatic void model_reset();
    m_state = REC_IDLE;
    m_next = 0;
    m_wrapped = 1'b0;
    m_trig_index = 0;
    m_oldest = 0;
    m_trig_seen = 1'b0;
    m_sup_normal = 1'b1;
    m_arm = 1'b0;
    m_trig_en = '0;
    m_select = REC_CFG_RESET[1];
    m_pre = int'(REC_CFG_RESET[2]);
    m_index = 0;
    m_start_pulse = 1'b0;
    m_stop_pulse = 1'b0;
    m_trigger_pulse = 1'b0;
    t_sampled = 1'b0;
    t_wait = 1'b0;
    t_waits = 0;
  endfunction

  function automatic logic [63:0] model_record();
    logic [63:0] record;
    record = '0;
    for (int slot = 0; slot < REC_SLOTS; slot++) begin
      if (int'(m_select[slot]) < N_OBS) begin
        record[16*slot+:16] = obs[m_select[slot]][27:12];
      end
    end
    return record;
  endfunction

  function automatic int read_pos();
    return ((m_wrapped ? m_next : 0) + m_index) % REC_DEPTH;
  endfunction

  function automatic logic [31:0] status_word();
    rec_stat_t stat;
    stat = '0;
    stat.state = m_state;
    stat.wrapped = m_wrapped;
    stat.next = REC_IDX_W'(m_next);
    stat.trig_index = REC_IDX_W'(m_trig_index);
    return stat;
  endfunction

  // step the model on every clock, sampled mid-cycle
  always @(negedge clk) begin
    int word;
    bit write;
    bit trig_now;
    bit trig_record;
    bit last;
    bit sample;
    bit complete;
    bit data_read;

    clocks++;
    if (clocks > MAX_CLOCKS) begin
      $display("TEST FAILED");
      $fatal(1, "cycle watchdog expired");
    end

    if (!rst_n) begin
      // a transfer held over reset is answered against the reset state, and
      // a data read reads the macro in every clock of the reset
      model_reset();
      t_hold = 1'b0;
      if (psel) begin
        word = (int'(paddr) - int'(REC_BASE)) / 4;
        data_read = !pwrite && (word == REC_DATA_LO_WORD || word == REC_DATA_HI_WORD);
        t_sampled = 1'b1;
        t_check = data_read && m_written[0];
        t_data = (word == REC_DATA_HI_WORD) ? m_ring[0][63:32] : m_ring[0][31:0];
        t_hold = data_read;
        t_expect = t_hold ? 1 : 0;
      end
    end else begin
      // check the recorder outputs against the model
      if (rec_stat !== rec_stat_t'(status_word()))
        report($sformatf("REC_STATUS %h, expected %h", rec_stat, status_word()));

      word = (int'(paddr) - int'(REC_BASE)) / 4;
      sample = psel && !(penable && pready);
      complete = psel && penable && pready;
      data_read = psel && !pwrite && (word == REC_DATA_LO_WORD || word == REC_DATA_HI_WORD);
      write = apex && (m_state == REC_ARMED || m_state == REC_TRIGGERED);

      // the transfer completes: compare the sampled response
      if (complete) begin
        if (!t_sampled) report("transfer completed without a sample clock");
        if (!pwrite && t_check) begin
          reads_checked++;
          if (prdata !== t_data)
            report($sformatf("read %h: %h, expected %h", paddr, prdata, t_data));
        end
        if (pslverr !== 1'b0) report($sformatf("PSLVERR on %h", paddr));
        if (data_read && t_waits != t_expect)
          report($sformatf(
                 "read %h took %0d wait states, expected %0d", paddr, t_waits, t_expect));
        t_sampled = 1'b0;
        t_wait = 1'b0;
        t_waits = 0;
      end else if (psel && penable && !pready) begin
        t_waits++;
      end

      // the clock after a macro read takes its word and samples nothing
      hold_now = t_hold;
      t_hold   = 1'b0;

      // sample the data of a read in the clock that reads the macro
      if (sample && !t_wait && !hold_now) begin
        t_sampled = 1'b1;
        t_check   = 1'b0;
        if (!pwrite && word == REC_STATUS_WORD) begin
          t_check = 1'b1;
          t_data  = status_word();
        end else if (!pwrite && word == REC_INDEX_WORD) begin
          t_check = 1'b1;
          t_data  = 32'(m_index);
        end else if (!pwrite && word == REC_CTRL_WORD) begin
          t_check = 1'b1;
          t_data  = {21'd0, m_trig_en, 7'd0, m_arm};
        end else if (data_read && write) begin
          t_wait = 1'b1;
          t_collisions++;
        end
      end

      // a data read in a clock without a record write reads the macro now
      // and waits for its word, one clock more after a collision
      if (sample && data_read && !write && !hold_now) begin
        int pos;
        pos = read_pos();
        t_sampled = 1'b1;
        t_check = m_written[pos];
        t_data = (word == REC_DATA_HI_WORD) ? m_ring[pos][63:32] : m_ring[pos][31:0];
        t_hold = 1'b1;
        t_expect = t_wait ? 2 : 1;
      end

      // recorder step of this clock
      trig_now = m_state == REC_ARMED && ((m_trig_en[0] && fault_evt) ||
          (m_trig_en[1] && m_sup_normal && sup_state != SUP_NORMAL) ||
          (m_trig_en[2] && m_trigger_pulse));
      trig_record = write && m_state == REC_ARMED && (m_trig_seen || trig_now);
      last = 1'b0;
      if (write) begin
        m_ring[m_next] = model_record();
        m_written[m_next] = 1'b1;
        m_records++;
        if (trig_record) begin
          m_trig_index = (m_wrapped || m_next >= m_pre) ? m_pre : m_next;
          m_oldest = (m_next - m_trig_index + REC_DEPTH) % REC_DEPTH;
          m_trig_pos = m_next;
          m_trig_seen = 1'b0;
          m_triggers++;
        end
        last = (trig_record || m_state == REC_TRIGGERED) && (m_next + 1) % REC_DEPTH == m_oldest;
        if (m_next == REC_DEPTH - 1) m_wrapped = 1'b1;
        m_next = (m_next + 1) % REC_DEPTH;
        if (last) begin
          m_state = REC_DONE;
          m_dones++;
        end else if (trig_record) begin
          m_state = REC_TRIGGERED;
        end
      end else if (trig_now) begin
        m_trig_seen = 1'b1;
      end
      if (m_stop_pulse) begin
        m_state = REC_IDLE;
        m_trig_seen = 1'b0;
      end else if (m_start_pulse && (m_state == REC_IDLE || m_state == REC_DONE)) begin
        m_state = REC_ARMED;
        m_next = 0;
        m_wrapped = 1'b0;
        m_trig_index = 0;
        m_trig_seen = 1'b0;
        for (int p = 0; p < REC_DEPTH; p++) m_written[p] = 1'b0;
      end
      m_sup_normal = sup_state == SUP_NORMAL;


      // Register writes take effect at the end of the access clock. ARM
      // clears itself in the clock that enters DONE unless written there.
      m_start_pulse = 1'b0;
      m_stop_pulse = 1'b0;
      m_trigger_pulse = 1'b0;
      if (last) m_arm = 1'b0;
      if (complete && pwrite && pstrb[0] && word == REC_CTRL_WORD) begin
        m_arm = pwdata[0];
        m_trig_en = pwdata[10:8];
        m_start_pulse = pwdata[0];
        m_stop_pulse = !pwdata[0];
        m_trigger_pulse = pwdata[1];
      end
      if (complete && pwrite && word == 1) begin
        for (int b = 0; b < 4; b++) if (pstrb[b]) m_select[b] = pwdata[8*b+:8];
      end
      if (complete && pwrite && word == 2) begin
        if (pstrb[0]) m_pre = (m_pre & 'h100) | int'(pwdata[7:0]);
        if (pstrb[1]) m_pre = (m_pre & 'hFF) | (int'(pwdata[8]) << 8);
      end
      if (complete && pwrite && word == REC_INDEX_WORD) begin
        if (pstrb[0]) m_index = (m_index & 'h100) | int'(pwdata[7:0]);
        if (pstrb[1]) m_index = (m_index & 'hFF) | (int'(pwdata[8]) << 8);
      end
      if (complete && !pwrite && word == REC_DATA_HI_WORD) m_index = (m_index + 1) % REC_DEPTH;
    end
  end

  // new observation values every clock
  always @(posedge clk) begin
    #1;
    for (int code = 0; code < N_OBS; code++) obs[code] = $urandom;
  end

  // directed-check helpers
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  function automatic logic [11:0] rec_addr(input int word);
    return 12'(int'(REC_BASE) + 4 * word);
  endfunction

  task automatic wr(input int word, input logic [31:0] data);
    bit err;
    u_host.write(rec_addr(word), data, err);
  endtask

  task automatic rd(input int word, output logic [31:0] data);
    bit err;
    u_host.read(rec_addr(word), data, err);
  endtask

  // Apexes come every TICK clocks from a free-running counter, so
  // transfers land on them at every phase.
  bit run_apex = 1'b0;
  int apex_phase = 0;
  always @(posedge clk) begin
    #1;
    apex_phase = (apex_phase + 1) % TICK;
    apex = run_apex && apex_phase == 0;
  end

  task automatic wait_ticks(input int count);
    repeat (count * TICK) step();
  endtask

  task automatic wait_state(input rec_state_e state, input int limit_ticks);
    int waited = 0;
    while (rec_stat.state != state && waited < limit_ticks * TICK) begin
      step();
      waited++;
    end
    if (rec_stat.state != state)
      report($sformatf("state %s not reached in %0d ticks", state.name(), limit_ticks));
  endtask

  task automatic arm(input int pre, input logic [2:0] sources);
    wr(2, 32'(pre));
    wr(REC_CTRL_WORD, 32'h0);
    wr(REC_CTRL_WORD, {21'd0, sources, 8'h01});
  endtask

  // read every record from the oldest, the model checks each word
  task automatic read_ring();
    logic [31:0] data;
    wr(REC_INDEX_WORD, 32'd0);
    for (int i = 0; i < REC_DEPTH; i++) begin
      rd(REC_DATA_LO_WORD, data);
      rd(REC_DATA_HI_WORD, data);
    end
  endtask

  task automatic pulse_fault();
    fault_evt = 1'b1;
    step();
    fault_evt = 1'b0;
  endtask

  task automatic expect_status(input rec_state_e state, input int trig_index);
    logic [31:0] data;
    rec_stat_t stat;
    rd(REC_STATUS_WORD, data);
    stat = rec_stat_t'(data);
    if (stat.state != state || int'(stat.trig_index) != trig_index)
      report($sformatf(
             "REC_STATUS state %s index %0d, expected %s index %0d",
             stat.state.name(),
             stat.trig_index,
             state.name(),
             trig_index
             ));
  endtask

  // pre-trigger window with a wrapped ring and a fault trigger
  task automatic case_window();
    $display("[rec] window: PRE 100, ring wrapped before a fault trigger");
    wr(1, 32'h0B0A_0100);
    arm(100, 3'b001);
    wait_ticks(700);
    repeat ($urandom_range(TICK - 1)) step();
    pulse_fault();
    wait_state(REC_DONE, 420);
    expect_status(REC_DONE, 100);
    $display("[rec] window: trigger record at ring position %0d, reading 512 records", m_trig_pos);
    read_ring();
    wait_ticks(3);
    if (m_records == 0 || m_dones == 0) report("no recording finished");
  endtask

  // trigger records at index 0 and 511, and a trigger before the window fills
  task automatic case_edges();
    $display("[rec] edges: PRE 0, host trigger, trigger record at index 0");
    arm(0, 3'b100);
    wait_ticks(30);
    wr(REC_CTRL_WORD, 32'h0000_0403);
    wait_state(REC_DONE, 520);
    expect_status(REC_DONE, 0);
    read_ring();

    $display("[rec] edges: PRE 511, supervisor trigger after a wrap, record at index 511");
    arm(511, 3'b010);
    wait_ticks(530);
    sup_state = SUP_SAG;
    step();
    wait_state(REC_DONE, 3);
    expect_status(REC_DONE, 511);
    read_ring();
    sup_state = SUP_NORMAL;

    $display("[rec] edges: armed while already in SAG, only a new departure from NORMAL triggers");
    sup_state = SUP_SAG;
    repeat (3) step();
    arm(20, 3'b010);
    wait_ticks(40);
    if (rec_stat.state != REC_ARMED) report("a supervisor already outside NORMAL triggered");
    sup_state = SUP_NORMAL;
    wait_ticks(2);
    sup_state = SUP_RECOVERY;
    step();
    wait_state(REC_DONE, 520);
    expect_status(REC_DONE, 20);
    sup_state = SUP_NORMAL;

    $display("[rec] edges: PRE 300, fault after 40 records, window cut to 40");
    arm(300, 3'b001);
    wait_ticks(40);
    repeat (3) step();
    pulse_fault();
    wait_state(REC_DONE, 520);
    expect_status(REC_DONE, int'(m_trig_index));
    if (m_trig_index >= 300) report("early trigger kept the full window");
    read_ring();
  endtask

  // host reads that meet the record write, and a trigger during a read
  task automatic case_collide();
    logic [31:0] data;
    int earlier;
    $display("[rec] collide: data reads started in every clock of a tick while recording");
    arm(50, 3'b001);
    wait_ticks(20);
    earlier = t_collisions;
    for (int phase = 0; phase < 3 * TICK; phase++) begin
      wr(REC_INDEX_WORD, 32'($urandom_range(REC_DEPTH - 1)));
      repeat (phase % TICK) step();
      if ($urandom_range(1)) rd(REC_DATA_LO_WORD, data);
      else rd(REC_DATA_HI_WORD, data);
    end
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      while (apex_phase != TICK - 1) @(negedge clk);
      step();
      if (i % 2 == 0) rd(REC_DATA_LO_WORD, data);
      else rd(REC_DATA_HI_WORD, data);
    end
    if (t_collisions < earlier + 8) report("a read in an apex clock did not wait");
    $display("[rec] collide: %0d reads met a record write", t_collisions - earlier);

    $display("[rec] collide: fault in the access clock of a data read");
    fork
      rd(REC_DATA_LO_WORD, data);
      begin
        step();
        pulse_fault();
      end
    join
    wait_state(REC_DONE, 520);
    read_ring();
  endtask

  // reset while recording, then a clean recording after it
  task automatic case_reset();
    logic [31:0] data;
    $display("[rec] reset: reset in ARMED and in TRIGGERED");
    arm(20, 3'b001);
    wait_ticks(30);
    rst_n = 1'b0;
    repeat (2) step();
    rst_n = 1'b1;
    expect_status(REC_IDLE, 0);
    arm(20, 3'b001);
    wait_ticks(10);
    pulse_fault();
    wait_ticks(5);
    fork
      rd(REC_STATUS_WORD, data);
      begin
        step();
        rst_n = 1'b0;
        step();
        rst_n = 1'b1;
      end
    join
    expect_status(REC_IDLE, 0);

    $display("[rec] reset: data read held over a reset");
    fork
      rd(REC_DATA_LO_WORD, data);
      begin
        step();
        rst_n = 1'b0;
        repeat (3) step();
        rst_n = 1'b1;
      end
    join

    $display("[rec] reset: record again after the reset");
    arm(64, 3'b001);
    wait_ticks(100);
    pulse_fault();
    wait_state(REC_DONE, 520);
    expect_status(REC_DONE, 64);
    read_ring();
  endtask

  // status events and a disarm
  task automatic case_events();
    logic [31:0] data;
    bit err;
    $display("[rec] events: REC_TRIGGER and REC_DONE in GLB_STATUS");
    u_host.write(12'(int'(GLB_BASE) + 4 * GLB_STATUS_WORD), '1, err);
    arm(10, 3'b001);
    wait_ticks(20);
    pulse_fault();
    wait_state(REC_DONE, 520);
    u_host.read(12'(int'(GLB_BASE) + 4 * GLB_STATUS_WORD), data, err);
    if (!data[STATUS_REC_TRIGGER] || !data[STATUS_REC_DONE])
      report($sformatf("GLB_STATUS %h lacks the recorder events", data));

    $display("[rec] events: disarm while ARMED stops the ring");
    arm(10, 3'b001);
    wait_ticks(5);
    wr(REC_CTRL_WORD, 32'h0);
    wait_ticks(3);
    expect_status(REC_IDLE, 0);
  endtask

  // count the two collisions of the arm case
  int arm_in_done = 0;
  int stop_at_trigger = 0;

  always @(posedge clk) begin
    if (rst_n && u_regs.rec_ctrl_wr && pstrb[0] && pwdata[0] && rec_done_evt) arm_in_done++;
    if (rst_n && rec_stop && rec_trigger_evt) stop_at_trigger++;
  end

  // ARM clears itself in DONE, and a read-modify-write keeps the ring
  task automatic case_arm();
    logic [31:0] data;
    int trig_index;
    $display("[rec] arm: ARM reads 0 in DONE, a read-modify-write of REC_CTRL keeps the ring");
    arm(30, 3'b011);
    wait_ticks(40);
    pulse_fault();
    wait_state(REC_DONE, 520);
    rd(REC_CTRL_WORD, data);
    if (data[0]) report($sformatf("REC_CTRL %h: ARM still set in DONE", data));
    trig_index = int'(m_trig_index);
    wr(REC_CTRL_WORD, data & ~32'h0000_0200);
    wait_ticks(3);
    expect_status(REC_IDLE, trig_index);
    if (rec_stat.next != REC_IDX_W'(m_trig_pos + REC_DEPTH - trig_index))
      report("the read-modify-write moved the ring");
    read_ring();

    $display("[rec] arm: write of ARM = 1 in the clock that enters DONE arms again");
    for (int lead = 1; lead <= TICK && arm_in_done == 0; lead++) begin
      arm(5, 3'b001);
      wait_ticks(8);
      pulse_fault();
      while (!(rec_stat.state == REC_TRIGGERED && u_rec.next_pos == u_rec.oldest_r)) step();
      while (apex_phase != (TICK - lead) % TICK) step();
      wr(REC_CTRL_WORD, 32'h0000_0101);
      wait_ticks(2);
    end
    if (arm_in_done == 0) report("no ARM = 1 write met the last record");
    else if (rec_stat.state != REC_ARMED) report("ARM = 1 in the DONE clock did not arm");

    $display("[rec] arm: ARM = 0 seen in the apex clock of a fault trigger");
    for (int lead = 1; lead <= TICK && stop_at_trigger == 0; lead++) begin
      arm(5, 3'b001);
      wait_ticks(3);
      while (apex_phase != (TICK - lead) % TICK) step();
      fork
        wr(REC_CTRL_WORD, 32'h0000_0100);
        begin
          while (apex_phase != 0) step();
          fault_evt = 1'b1;
          step();
          fault_evt = 1'b0;
        end
      join
      wait_ticks(2);
    end
    if (stop_at_trigger == 0) report("no ARM = 0 met a trigger record");
    expect_status(REC_IDLE, int'(m_trig_index));
  endtask

  // Step to two time units after the edge, clear of the apex counter that
  // changes one unit after it.
  task automatic next_clock();
    @(posedge clk);
    #2;
  endtask

  // stop in the clock that lies lead clocks before an apex clock
  task automatic align_apex(input int lead);
    do next_clock(); while (apex_phase != (TICK - lead) % TICK);
  endtask

  task automatic clear_glb_status();
    bit err;
    u_host.write(12'(int'(GLB_BASE) + 4 * GLB_STATUS_WORD), '1, err);
  endtask

  task automatic read_glb_status(output logic [31:0] data);
    bit err;
    u_host.read(12'(int'(GLB_BASE) + 4 * GLB_STATUS_WORD), data, err);
  endtask

  function automatic int trig_index_at(input int position, input int pre, input bit wrapped);
    return (wrapped || position >= pre) ? pre : position;
  endfunction

  // a trigger from each source in a record write clock, then a restart from DONE
  task automatic case_trigger_on_write();
    string names[3] = '{"fault", "supervisor", "host"};
    logic [31:0] data;
    int position;
    int index;
    for (int source = 0; source < 3; source++) begin
      $display("[rec] meet: %s trigger in a record write clock", names[source]);
      arm(10, 3'(1 << source));
      wait_ticks(25 + source);

      // the host trigger is counted in the clock after the access clock
      align_apex(source == 2 ? 2 : 0);
      position = m_next;
      case (source)
        0: begin
          fault_evt = 1'b1;
          next_clock();
          fault_evt = 1'b0;
        end
        1: begin
          sup_state = SUP_SAG;
          next_clock();
        end
        default: begin
          wr(REC_CTRL_WORD, 32'h0000_0403);
          next_clock();
        end
      endcase

      // the record of the apex clock is the trigger record
      index = trig_index_at(position, 10, 1'b0);
      if (rec_stat.state != REC_TRIGGERED || int'(rec_stat.trig_index) != index
          || int'(rec_stat.next) != position + 1)
        report($sformatf(
               "%s trigger at record %0d: state %s TRIG_INDEX %0d NEXT %0d, expected TRIGGERED %0d %0d",
               names[source],
               position,
               rec_stat.state.name(),
               rec_stat.trig_index,
               rec_stat.next,
               index,
               position + 1
               ));
      wait_state(REC_DONE, 520);
      expect_status(REC_DONE, index);
      if (int'(rec_stat.next) != position - index)
        report($sformatf("ring ended at %0d, expected %0d", rec_stat.next, position - index));
      sup_state = SUP_NORMAL;
    end

    $display("[rec] meet: ARM = 1 written in DONE restarts the ring at once");
    wr(REC_CTRL_WORD, 32'h0000_0101);
    next_clock();
    if (rec_stat.state != REC_ARMED || rec_stat.next != 0 || rec_stat.wrapped
        || rec_stat.trig_index != 0)
      report($sformatf("restart from DONE left REC_STATUS %h", rec_stat));
    rd(REC_CTRL_WORD, data);
    if (data[0] !== 1'b1) report($sformatf("REC_CTRL %h after the restart", data));
    wait_ticks(15);
    pulse_fault();
    wait_state(REC_DONE, 520);
    expect_status(REC_DONE, 10);
    read_ring();
  endtask

  // host triggers while IDLE, alone and together with ARM = 1
  task automatic case_trigger_idle();
    logic [31:0] data;
    rec_stat_t kept;
    $display("[rec] meet: TRIGGER written while IDLE is ignored");
    wr(REC_CTRL_WORD, 32'h0);
    next_clock();
    kept = rec_stat;
    clear_glb_status();
    wr(REC_CTRL_WORD, 32'h0000_0402);
    wait_ticks(3);
    if (rec_stat !== kept) report($sformatf("REC_STATUS %h moved from %h", rec_stat, kept));
    read_glb_status(data);
    if (data[STATUS_REC_TRIGGER]) report("a trigger in IDLE set REC_TRIGGER");

    $display("[rec] meet: TRIGGER with ARM = 1 from IDLE arms and is ignored");
    wr(2, 32'd200);
    wr(REC_CTRL_WORD, 32'h0000_0403);
    wait_ticks(530);
    if (rec_stat.state != REC_ARMED || !rec_stat.wrapped)
      report($sformatf("after 530 ticks REC_STATUS %h, expected ARMED and WRAPPED", rec_stat));
    read_glb_status(data);
    if (data[STATUS_REC_TRIGGER]) report("the TRIGGER written with ARM set REC_TRIGGER");
    wr(REC_CTRL_WORD, 32'h0000_0403);
    wait_state(REC_DONE, 320);
    expect_status(REC_DONE, 200);
    read_ring();
  endtask

  // ARM = 0 reaching the recorder in the apex clock of the trigger record
  task automatic case_disarm_on_trigger();
    logic [31:0] data;
    int position;
    int index;
    for (int latched = 0; latched < 2; latched++) begin
      string when;
      when = latched ? "latched earlier in the tick" : "in the same clock";
      $display("[rec] meet: ARM = 0 in the clock of the trigger record, trigger %s", when);
      arm(10, 3'b001);
      wait_ticks(20 + latched);
      clear_glb_status();

      // write with its setup clock two clocks before the apex
      if (latched) begin
        align_apex(5);
        pulse_fault();
        align_apex(2);
      end else begin
        align_apex(2);
      end
      position = m_next;
      fork
        wr(REC_CTRL_WORD, 32'h0000_0100);
        if (!latched) begin
          next_clock();
          next_clock();
          fault_evt = 1'b1;
          next_clock();
          fault_evt = 1'b0;
        end
      join
      wait_ticks(2);

      // the trigger record is written and kept, then the recorder stops
      index = trig_index_at(position, 10, 1'b0);
      if (rec_stat.state != REC_IDLE || int'(rec_stat.trig_index) != index
          || int'(rec_stat.next) != position + 1 || rec_stat.wrapped)
        report($sformatf(
               "disarm at record %0d: REC_STATUS %h, expected IDLE, TRIG_INDEX %0d, NEXT %0d",
               position,
               rec_stat,
               index,
               position + 1
               ));
      read_glb_status(data);
      if (!data[STATUS_REC_TRIGGER] || data[STATUS_REC_DONE])
        report($sformatf("GLB_STATUS %h, expected REC_TRIGGER without REC_DONE", data));
      wr(REC_INDEX_WORD, 32'(position));
      rd(REC_DATA_LO_WORD, data);
      rd(REC_DATA_HI_WORD, data);
    end
  endtask

  // the cut signals and the first codes past the last signal
  task automatic case_codes();
    logic [31:0] data;
    int unsigned nonzero = 0;
    $display("[rec] codes: slots 0 and 1 record codes 28 and 29, codes 30 and 255 record 0");
    if (N_OBS != 30) report($sformatf("%0d observation codes, the register guide has 30", N_OBS));
    wr(1, 32'hFF1E_1D1C);
    arm(10, 3'b100);
    wait_ticks(20);
    wr(REC_CTRL_WORD, 32'h0000_0403);
    wait_state(REC_DONE, 520);
    expect_status(REC_DONE, 10);
    read_ring();
    wr(REC_INDEX_WORD, 32'd0);
    for (int i = 0; i < 32; i++) begin
      rd(REC_DATA_LO_WORD, data);
      if (data != '0) nonzero++;
      rd(REC_DATA_HI_WORD, data);
      if (data != '0)
        report($sformatf("record %0d: codes 30 and 255 read %h, expected 0", i, data));
    end
    if (nonzero == 0) report("codes 28 and 29 recorded 0 in each of 32 records");
    wr(1, REC_CFG_RESET[1]);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[rec] seed %0d", seed);
    model_reset();
    for (int p = 0; p < REC_DEPTH; p++) m_written[p] = 1'b0;
    m_records = 0;
    m_triggers = 0;
    m_dones = 0;
    repeat (3) step();
    rst_n = 1'b1;
    run_apex = 1'b1;
    step();

    case_window();
    case_edges();
    case_collide();
    case_reset();
    case_events();
    case_arm();
    case_trigger_on_write();
    case_trigger_idle();
    case_disarm_on_trigger();
    case_codes();
    u_host.idle(4);

    $display("[rec] %0d records, %0d triggers, %0d rings done, %0d reads checked, %0d collisions",
             m_records, m_triggers, m_dones, reads_checked, t_collisions);
    if (errors == 0 && reads_checked > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
