// APB port cases at the pins of imb_top

  // addresses and fields of the register header
  localparam logic [11:0] A_GLB_ID = 12'h000;
  localparam logic [11:0] A_GLB_VERSION = 12'h004;
  localparam logic [11:0] A_GLB_CTRL = 12'h008;
  localparam logic [11:0] A_GLB_COMMIT = 12'h00C;
  localparam logic [11:0] A_GLB_IRQ_EN = 12'h014;
  localparam logic [11:0] A_GLB_STAT = 12'h018;
  localparam logic [11:0] A_SEQ_STAT0 = 12'h08C;
  localparam logic [11:0] A_REC_CTRL = 12'h300;
  localparam logic [11:0] A_REC_SELECT = 12'h304;
  localparam logic [11:0] A_REC_PRE = 12'h308;
  localparam logic [11:0] A_REC_STATUS = 12'h30C;
  localparam logic [11:0] A_REC_INDEX = 12'h310;
  localparam logic [11:0] A_REC_DATA_LO = 12'h314;
  localparam logic [11:0] A_REC_DATA_HI = 12'h318;
  localparam logic [11:0] A_SYNC_GAIN_VA = 12'h404;
  localparam logic [11:0] A_CC_OFS_ICC = 12'h510;
  localparam logic [11:0] A_CC_KP = 12'h530;
  localparam logic [11:0] A_CC_KI_TS = 12'h534;
  localparam logic [11:0] A_CC_KP_N = 12'h554;
  localparam logic [11:0] A_OUTER_WORD1 = 12'h604;
  localparam logic [11:0] A_MOD_GAIN_VP = 12'h704;
  localparam logic [11:0] ACTIVE_OFFSET = 12'h400;
  localparam logic [31:0] ID_VALUE = 32'h494D_4250;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] REC_SELECT_RESET = 32'h1B0D_0F0E;
  localparam logic [31:0] CC_KP_RESET = 32'h0000_4000;
  localparam logic [31:0] COEF_MASK = 32'h0003_FFFF;

  // idle modes of the host
  localparam int HOST_HOLD = 0;
  localparam int HOST_RANDOM = 1;
  localparam int HOST_UNKNOWN = 2;

  // default half period of PWM_CFG0
  localparam int APB_T_HALF = 5000;

  // Slot codes: calibrated va and the three shadow compares, then code 30,
  // which records zero.
  localparam logic [31:0] REC_SELECT_LIVE = 32'h1817_1600;
  localparam logic [31:0] REC_SELECT_ZERO = 32'h1E1E_1E1E;

  // one transfer as the pins showed it
  typedef struct {
    longint setup;
    longint done;
    bit write;
    logic [11:0] addr;
    logic [31:0] rdata;
    bit err;
    bit setup_reset;
    bit access_reset;
    bit record_setup;
  } apb_seen_t;

  bit apb_watch = 0;
  bit apb_trace = 0;
  int unsigned apb_errors = 0;
  int unsigned apb_seen_count = 0;
  apb_seen_t apb_last;

  // pin state kept by the monitor
  logic [1:0] apb_pin_history = 2'b00;
  bit apb_reset_prev = 1;
  longint apb_reset_end = 0;
  longint apb_valley = 0;
  bit apb_valley_valid = 0;
  int unsigned apb_apex_count = 0;
  bit apb_recording = 0;

  // transfer in flight
  bit apb_active = 0;
  apb_seen_t apb_flight;
  longint apb_expect_done;
  logic [31:0] apb_wdata;
  logic [3:0] apb_strb;

  // expected contents of the registers that the case writes
  logic [31:0] pin_value[logic [11:0]];
  logic [31:0] pin_mask[logic [11:0]];
  logic [31:0] pin_reset[logic [11:0]];

  function automatic void apb_error(string msg);
    apb_errors++;
    if (apb_errors <= 80) error(msg);
    else error_count++;
  endfunction

  function automatic bit rec_data_addr(logic [11:0] addr);
    return addr[11:2] == A_REC_DATA_LO[11:2] || addr[11:2] == A_REC_DATA_HI[11:2];
  endfunction

  function automatic bit pending_bank_addr(logic [11:0] addr);
    return addr >= 12'h400 && addr < 12'h800;
  endfunction

  // Decode the address map of the Registers page and the word counts of the
  // register header.
  function automatic bit mapped(logic [11:0] addr);
    int word = int'(addr[6:2]);
    int bank_word = int'(addr[7:2]);
    case (addr[11:7])
      5'h00: return word < 7;
      5'h01: return word < 3 + 3;
      5'h02: return word < 3 + 5;
      5'h03: return word < 2 + 2;
      5'h04: return word < 8 + 4;
      5'h05: return word < 12 + 1;
      5'h06: return word < 7;
      5'h07: return 0;
      default: ;
    endcase
    if (addr >= 12'hC00) return 0;
    case (addr[9:8])
      2'd0: return bank_word < 19;
      2'd1: return bank_word < 36;
      2'd2: return bank_word < 18;
      default: return bank_word < 6;
    endcase
  endfunction

  // Check the APB pins in every clock. The response of clock n is taken at
  // its falling edge and judged at the rising edge that ends it, together
  // with the request as the chip samples it there. The reset synchronizer
  // makes the reset of clock n the pin of clock n-2.
  logic apb_out_ready;
  logic [31:0] apb_out_rdata;
  logic apb_out_err;
  logic apb_out_sync;
  longint apb_out_clock;

  always @(negedge clk) begin
    apb_out_ready = pready;
    apb_out_rdata = prdata;
    apb_out_err = pslverr;
    apb_out_sync = sync_out;
    apb_out_clock = cycle;
  end

  // The response ports come from flops, so they must not move inside a clock
  // when the request lines change 1 ns after the edge.
  logic apb_early_ready;
  logic [31:0] apb_early_rdata;
  logic apb_early_err;
  bit apb_early_taken = 0;

  always @(posedge clk) begin
    if (apb_watch) begin
      #0.5;
      apb_early_ready = pready;
      apb_early_rdata = prdata;
      apb_early_err = pslverr;
      apb_early_taken = 1;
    end
  end

  always @(negedge clk) begin
    if (apb_early_taken &&
        (pready !== apb_early_ready || prdata !== apb_early_rdata || pslverr !== apb_early_err))
      apb_error($sformatf("response changed inside clock %0d (PREADY %b to %b, PRDATA %08x to %08x, PSLVERR %b to %b)",
                          cycle, apb_early_ready, pready, apb_early_rdata, prdata, apb_early_err, pslverr));
    apb_early_taken = 0;
  end

  always @(posedge clk) begin
    bit in_reset;
    in_reset = !apb_pin_history[1];
    apb_pin_history = {apb_pin_history[0], rst_n};
    if (apb_watch) apb_monitor(in_reset);
    apb_reset_prev = in_reset;
  end

  function automatic void apb_monitor(bit in_reset);
    bit apex;
    bit access;
    longint now = apb_out_clock;
    logic ready = apb_out_ready;
    logic [31:0] rdata = apb_out_rdata;
    logic err = apb_out_err;

    if (!in_reset && apb_reset_prev) apb_reset_end = now;

    // follow the apexes from the valley pulse of o_sync
    if (apb_out_sync && !in_reset) begin
      if (apb_valley_valid && now - apb_valley != 2 * APB_T_HALF)
        apb_error($sformatf("o_sync %0d clocks after the previous valley, T_HALF is %0d", now - apb_valley,
                            APB_T_HALF));
      apb_valley = now;
      apb_valley_valid = 1;
    end
    if (in_reset) begin
      apb_valley_valid = 0;
      apb_recording = 0;
    end
    apex = apb_valley_valid && (now - apb_valley) % APB_T_HALF == 0;
    if (apex) apb_apex_count++;

    // response ports outside the access phase and in reset
    if (in_reset && ready) apb_error("PREADY high while the reset is asserted");
    access = psel && penable;
    if (!access && rdata !== 32'h0) apb_error($sformatf("PRDATA %08x outside the access phase", rdata));
    if (!access && err !== 1'b0) apb_error("PSLVERR high outside the access phase");

    // setup clock
    if (psel && !penable) begin
      if (apb_active) apb_error("setup phase inside a transfer");
      apb_active = 1;
      apb_flight.setup = now;
      apb_flight.write = pwrite;
      apb_flight.addr = paddr;
      apb_flight.setup_reset = in_reset;
      apb_flight.access_reset = 0;
      apb_flight.record_setup = apex && apb_recording && !in_reset;
      apb_wdata = pwdata;
      apb_strb = pstrb;
      apb_expect_done = now + 1;
      if (!pwrite) apb_expect_done++;
      if (!pwrite && rec_data_addr(paddr) && apb_flight.record_setup) apb_expect_done++;
    end
    if (!access) return;

    // access clocks
    if (!apb_active) begin
      apb_error("access phase without a setup phase");
      return;
    end
    if (paddr !== apb_flight.addr || pwrite !== apb_flight.write || (pwrite && pwdata !== apb_wdata) ||
        pstrb !== apb_strb)
      apb_error("host changed the request inside a transfer");
    if (in_reset) apb_flight.access_reset = 1;
    if (apb_flight.write && rdata !== 32'h0)
      apb_error($sformatf("PRDATA %08x in an access clock of a write", rdata));
    if (!ready) begin
      if (!apb_flight.access_reset && now >= apb_expect_done)
        apb_error($sformatf("%s 0x%03x: PREADY low in clock %0d after the setup, expected to complete",
                            apb_flight.write ? "write" : "read", apb_flight.addr, now - apb_flight.setup));
      if (apb_flight.access_reset && !in_reset && now - apb_reset_end >= apb_reset_slack())
        apb_error($sformatf("%s 0x%03x: PREADY low in clock %0d after the reset",
                            apb_flight.write ? "write" : "read", apb_flight.addr, now - apb_reset_end + 1));
      if (!apb_flight.write && !in_reset && rdata !== 32'h0)
        apb_error($sformatf("read 0x%03x: PRDATA %08x in wait clock %0d", apb_flight.addr, rdata,
                            now - apb_flight.setup));
      return;
    end

    // completing clock
    if (apb_flight.access_reset) begin
      if (in_reset || now - apb_reset_end != apb_reset_slack())
        apb_error($sformatf("%s 0x%03x: completed in clock %0d after the reset, expected %s",
                            apb_flight.write ? "write" : "read", apb_flight.addr, now - apb_reset_end + 1,
                            apb_reset_slack() > 0 ? "the second" : "the first"));
    end else if (now != apb_expect_done) begin
      apb_error($sformatf("%s 0x%03x: %0d wait clocks, expected %0d", apb_flight.write ? "write" : "read",
                          apb_flight.addr, now - apb_flight.setup - 1, apb_expect_done - apb_flight.setup - 1));
    end
    if (err && rdata !== 32'h0)
      apb_error($sformatf("read 0x%03x: PRDATA %08x with PSLVERR", apb_flight.addr, rdata));
    if (!mapped(apb_flight.addr) && err !== 1'b1)
      apb_error($sformatf("%s 0x%03x: no PSLVERR for an unmapped address", apb_flight.write ? "write" : "read",
                          apb_flight.addr));
    if (mapped(apb_flight.addr) && !(apb_flight.write && pending_bank_addr(apb_flight.addr)) && err !== 1'b0)
      apb_error($sformatf("%s 0x%03x: PSLVERR for a mapped address", apb_flight.write ? "write" : "read",
                          apb_flight.addr));
    apb_flight.done = now;
    apb_flight.rdata = rdata;
    apb_flight.err = err;
    if (apb_trace) apb_print(now - apb_flight.setup - 1);
    apb_last = apb_flight;
    apb_seen_count++;
    apb_active = 0;
  endfunction

  // A recorder data read held over the reset completes one clock later
  // than other transfers.
  function automatic int apb_reset_slack();
    return !apb_flight.write && rec_data_addr(apb_flight.addr) ? 1 : 0;
  endfunction

  function automatic void apb_print(longint waits);
    string flags = "";
    if (apb_flight.setup_reset) flags = {flags, ", setup in reset"};
    if (apb_flight.access_reset) flags = {flags, ", access in reset"};
    if (apb_flight.record_setup) flags = {flags, ", setup in a record write"};
    if (apb_flight.err) flags = {flags, ", PSLVERR"};
    $display("  apb clock %0d %s 0x%03x %08x, %0d waits%s", apb_flight.setup, apb_flight.write ? "wr" : "rd",
             apb_flight.addr, apb_flight.write ? apb_wdata : apb_flight.rdata, waits, flags);
  endfunction

  // Start the next host call so that its setup clock is clock t.
  task automatic apb_at(longint t);
    @(negedge clk);
    if (cycle > t - 1) apb_error($sformatf("stimulus late: clock %0d, setup wanted in %0d", cycle, t));
    while (cycle < t - 1) @(negedge clk);
    @(posedge clk);
  endtask

  // Hold the reset pin low so that the synchronized reset covers clocks
  // first to last.
  task automatic apb_reset_window(longint first, longint last);
    apb_at(first - 2);
    #1 rst_n = 1'b0;
    apb_at(last - 1);
    #1 rst_n = 1'b1;
  endtask

  // wait for the first valley after now
  task automatic apb_wait_valley();
    longint from = cycle;
    do @(negedge clk); while (!(apb_valley_valid && apb_valley > from));
  endtask

  // first apex at least margin clocks ahead
  function automatic longint apb_next_apex(int margin);
    longint t = apb_valley;
    if (!apb_valley_valid) fail("apex asked for before o_sync has shown a valley");
    while (t < cycle + margin) t += APB_T_HALF;
    return t;
  endfunction

  task automatic apb_wait_apexes(int n);
    int unsigned target = apb_apex_count + n;
    do @(negedge clk); while (apb_apex_count < target);
  endtask

  // do one transfer and check it against the expectation
  task automatic apb_xfer(bit write, logic [11:0] addr, logic [31:0] wdata, bit expect_err,
                          logic [31:0] expect_data, string label, input logic [3:0] strb = 4'hf,
                          input bit check_data = 1);
    logic [31:0] rdata;
    logic err;
    int unsigned seen = apb_seen_count;
    u_apb.transfer(write, addr, wdata, write ? strb : 4'h0, rdata, err);
    if (apb_seen_count != seen + 1) apb_error($sformatf("%s: the monitor saw no transfer", label));
    if (err !== expect_err)
      apb_error($sformatf("%s: %s 0x%03x PSLVERR %b, expected %b", label, write ? "write" : "read", addr, err,
                          expect_err));
    if (!write && check_data && rdata !== expect_data)
      apb_error($sformatf("%s: read 0x%03x returned %08x, expected %08x", label, addr, rdata, expect_data));
  endtask

  task automatic pin_write(logic [11:0] addr, logic [31:0] data, string label, input bit expect_err = 0);
    apb_xfer(1, addr, data, expect_err, 32'h0, label);
    if (!expect_err && pin_value.exists(addr & 12'hFFC))
      pin_value[addr&12'hFFC] = apb_merge(addr & 12'hFFC, pin_value[addr&12'hFFC], data, 4'hf);
  endtask

  task automatic pin_read(logic [11:0] addr, logic [31:0] data, string label, input bit expect_err = 0);
    apb_xfer(0, addr, 32'h0, expect_err, expect_err ? 32'h0 : data, label);
  endtask

  // read a register that the case tracks
  task automatic pin_read_tracked(logic [11:0] addr, string label);
    pin_read(addr, pin_value[addr&12'hFFC], label);
  endtask

  task automatic pin_read_value(logic [11:0] addr, output logic [31:0] data, input string label);
    logic err;
    u_apb.transfer(0, addr, 32'h0, 4'h0, data, err);
    if (err !== 1'b0) apb_error($sformatf("%s: read 0x%03x PSLVERR", label, addr));
  endtask

  // apply a write with strobes through the write mask
  function automatic logic [31:0] apb_merge(logic [11:0] addr, logic [31:0] old, logic [31:0] data,
                                            logic [3:0] strb);
    logic [31:0] bytes;
    logic [31:0] next;
    for (int b = 0; b < 4; b++) bytes[8*b+:8] = strb[b] ? 8'hFF : 8'h00;
    next = (old & ~bytes) | (data & bytes);
    return (next & pin_mask[addr]) | (pin_reset[addr] & ~pin_mask[addr]);
  endfunction

  function automatic void apb_track(logic [11:0] addr, logic [31:0] mask, logic [31:0] reset_value);
    pin_mask[addr] = mask;
    pin_reset[addr] = reset_value;
    pin_value[addr] = reset_value;
  endfunction

  function automatic void apb_track_reset();
    foreach (pin_value[addr]) pin_value[addr] = pin_reset[addr];
  endfunction

  // the waits of the last transfer
  function automatic int apb_waits();
    return int'(apb_last.done - apb_last.setup - 1);
  endfunction

  function automatic void apb_expect_waits(int waits, string label);
    if (apb_waits() != waits)
      apb_error($sformatf("%s: %0d wait clocks, expected %0d", label, apb_waits(), waits));
  endfunction

  // reset of the pin for length clocks, then the first valley
  task automatic apb_plain_reset(int length);
    apb_reset_window(cycle + 4, cycle + 3 + length);
    apb_track_reset();
    apb_wait_valley();
  endtask

  // Every kind of transfer, back to back, in the idle mode of the host
  task automatic apb_traffic(string mode);
    logic [11:0] rw[$] = '{A_GLB_IRQ_EN, A_REC_SELECT, A_REC_PRE, A_REC_INDEX, A_CC_KP, A_CC_KI_TS, A_CC_KP_N};
    logic [11:0] unmapped[$] = '{12'h01C, 12'h07C, 12'h098, 12'h0FC, 12'h120, 12'h190, 12'h230, 12'h2B4,
                                 12'h31C, 12'h37C, 12'h380, 12'h390, 12'h3FC, 12'h44C, 12'h590, 12'h648,
                                 12'h718, 12'h84C, 12'h990, 12'hC00, 12'hC14, 12'hD30, 12'hF10, 12'hFFC};
    logic [11:0] read_only[$] = '{A_GLB_ID, A_GLB_VERSION, A_GLB_COMMIT, A_GLB_STAT, A_SEQ_STAT0, A_REC_STATUS,
                                  A_REC_DATA_LO, A_REC_DATA_HI, A_CC_KP + ACTIVE_OFFSET, 12'h800};
    logic [31:0] active_kp;
    logic [31:0] commit_word;
    int unsigned first = apb_seen_count;
    string label;

    // constants, register reads in a row
    label = {mode, " reads"};
    pin_read(A_GLB_ID, ID_VALUE, label);
    apb_expect_waits(1, label);
    pin_read(A_GLB_VERSION, VERSION_VALUE, label);
    pin_read(A_GLB_ID, ID_VALUE, label);
    pin_read(A_GLB_ID, ID_VALUE, label);
    pin_read(A_GLB_VERSION, VERSION_VALUE, label);

    // a read right after a write of the same address
    label = {mode, " write then read"};
    foreach (rw[i]) begin
      pin_write(rw[i], 32'h5A00_0000 + 32'h0001_1111 * (i + 1), label);
      apb_expect_waits(0, label);
      pin_read_tracked(rw[i], label);
      apb_expect_waits(1, label);
    end
    repeat (40) begin
      logic [11:0] addr = rw[$urandom_range(0, rw.size() - 1)];
      pin_write(addr, $urandom, label);
      pin_read_tracked(addr, label);
    end

    // reads of different addresses in consecutive transfers
    label = {mode, " consecutive reads"};
    repeat (60) begin
      int pick = $urandom_range(0, rw.size() + 2);
      if (pick < rw.size()) pin_read_tracked(rw[pick], label);
      else if (pick == rw.size()) pin_read(A_GLB_ID, ID_VALUE, label);
      else if (pick == rw.size() + 1) pin_read(A_GLB_VERSION, VERSION_VALUE, label);
      else pin_read(unmapped[$urandom_range(0, unmapped.size() - 1)], 32'h0, label, 1);
    end

    // a write of one address followed by a read of another
    label = {mode, " write then other read"};
    repeat (40) begin
      logic [11:0] to = rw[$urandom_range(0, rw.size() - 1)];
      logic [11:0] from = rw[$urandom_range(0, rw.size() - 1)];
      pin_write(to, $urandom, label);
      pin_read_tracked(from, label);
    end

    // unmapped addresses answer PSLVERR and change nothing
    label = {mode, " unmapped"};
    foreach (unmapped[i]) begin
      pin_write(unmapped[i], 32'hA5A5_0000 | 32'(i) | 32'h0000_0100, label, 1);
      apb_expect_waits(0, label);
      pin_read(unmapped[i], 32'h0, label, 1);
      apb_expect_waits(1, label);
    end
    pin_read(A_CC_OFS_ICC, 32'h0, label);
    pin_read(A_GLB_CTRL, 32'h0, label);
    foreach (rw[i]) pin_read_tracked(rw[i], label);

    // writes to read-only registers are ignored without an error
    label = {mode, " read-only"};
    pin_read_value(A_CC_KP + ACTIVE_OFFSET, active_kp, label);
    pin_read_value(A_GLB_COMMIT, commit_word, label);
    foreach (read_only[i]) begin
      pin_write(read_only[i], 32'hFFFF_FFFF, label);
      apb_expect_waits(0, label);
    end
    pin_read(A_GLB_ID, ID_VALUE, label);
    pin_read(A_GLB_VERSION, VERSION_VALUE, label);
    pin_read(A_CC_KP + ACTIVE_OFFSET, active_kp, label);
    pin_read(A_GLB_COMMIT, commit_word, label);
    pin_read_tracked(A_REC_INDEX, label);

    // bits outside the write mask, byte strobes and bits 1:0 of the address
    label = {mode, " masks and strobes"};
    foreach (rw[i]) begin
      pin_write(rw[i], 32'hFFFF_FFFF, label);
      pin_read_tracked(rw[i], label);
    end
    apb_xfer(1, A_REC_SELECT, 32'hAABB_CCDD, 0, 32'h0, label, 4'b0101);
    pin_value[A_REC_SELECT] = apb_merge(A_REC_SELECT, pin_value[A_REC_SELECT], 32'hAABB_CCDD, 4'b0101);
    pin_read_tracked(A_REC_SELECT, label);
    apb_xfer(1, A_GLB_IRQ_EN | 12'h3, 32'h1234_5678, 0, 32'h0, label, 4'b1010);
    pin_value[A_GLB_IRQ_EN] = apb_merge(A_GLB_IRQ_EN, pin_value[A_GLB_IRQ_EN], 32'h1234_5678, 4'b1010);
    pin_read_tracked(A_GLB_IRQ_EN | 12'h1, label);
    pin_write(A_REC_PRE | 12'h2, 32'h0000_0033, label);
    pin_read_tracked(A_REC_PRE | 12'h3, label);
    pin_write(A_GLB_CTRL, 32'hFFFF_FFF0, label);
    pin_read(A_GLB_CTRL, 32'h0, label);
    pin_write(A_REC_CTRL, 32'hFFFF_F8FC, label);
    pin_read(A_REC_CTRL, 32'h0, label);

    // random traffic with idle clocks between some transfers
    label = {mode, " random"};
    repeat (300) begin
      int pick = $urandom_range(0, 9);
      logic [11:0] addr = rw[$urandom_range(0, rw.size() - 1)];
      if (pick < 4) begin
        logic [3:0] strb = 4'($urandom);
        logic [31:0] value = $urandom;
        apb_xfer(1, addr | 12'($urandom_range(0, 3)), value, 0, 32'h0, label, strb);
        pin_value[addr] = apb_merge(addr, pin_value[addr], value, strb);
      end else if (pick < 7) pin_read_tracked(addr | 12'($urandom_range(0, 3)), label);
      else if (pick == 7) pin_read(unmapped[$urandom_range(0, unmapped.size() - 1)], 32'h0, label, 1);
      else if (pick == 8) pin_write(unmapped[$urandom_range(0, unmapped.size() - 1)], $urandom, label, 1);
      else pin_read(A_GLB_ID, ID_VALUE, label);
      repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0) @(posedge clk);
    end
    foreach (rw[i]) pin_read_tracked(rw[i], label);
    $display("  %s host: %0d transfers checked, %0d errors so far", mode, apb_seen_count - first, apb_errors);
  endtask

  // recorder data reads against the per-tick record write
  logic [31:0] apb_old_lo[8];
  logic [31:0] apb_old_hi[8];

  task automatic apb_record_arm();
    apb_wait_valley();
    apb_at(cycle + 4);
    pin_write(A_REC_CTRL, 32'h1, "arm");
    repeat (3) @(posedge clk);
    apb_recording = 1;
  endtask

  task automatic apb_record_stop();
    longint apex = apb_next_apex(0);
    // keep the stop away from an apex, because the monitor cannot know the
    // clock in which the recorder leaves ARMED
    if (apex - cycle < 20) apb_at(apex + 4);
    apb_recording = 0;
    pin_write(A_REC_CTRL, 32'h0, "stop");
  endtask

  task automatic apb_check_distinct(logic [31:0] old, string label);
    if (old == 32'h0)
      apb_error($sformatf("%s: the record before the write is zero, so the read order cannot be told", label));
  endtask

  task automatic case_apb_recorder();
    logic [31:0] status;
    longint apex;
    longint setup;
    string label;

    $display("recorder: record va and the compares for six ticks");
    pin_write(A_REC_SELECT, REC_SELECT_LIVE, "select");
    apb_record_arm();
    apb_wait_apexes(6);
    apb_record_stop();
    pin_read_value(A_REC_STATUS, status, "status");
    if (status[1:0] != 2'd0 || status[12:4] != 9'd6 || status[2])
      apb_error($sformatf("REC_STATUS %08x after six records and a stop, expected IDLE and NEXT 6", status));
    pin_write(A_REC_INDEX, 32'h0, "index");
    for (int p = 0; p < 6; p++) begin
      apb_xfer(0, A_REC_DATA_LO, 32'h0, 0, 32'h0, "readout", 4'h0, 0);
      apb_expect_waits(1, "REC_DATA_LO");
      apb_old_lo[p] = apb_last.rdata;
      apb_xfer(0, A_REC_DATA_HI, 32'h0, 0, 32'h0, "readout", 4'h0, 0);
      apb_expect_waits(1, "REC_DATA_HI");
      apb_old_hi[p] = apb_last.rdata;
      $display("  record %0d: %08x %08x", p, apb_old_hi[p], apb_old_lo[p]);
    end
    pin_read(A_REC_INDEX, 32'd6, "index after six REC_DATA_HI reads");
    apb_xfer(0, A_REC_DATA_LO, 32'h0, 0, 32'h0, "readout", 4'h0, 0);
    pin_read(A_REC_INDEX, 32'd6, "REC_DATA_LO leaves the index");
    apb_xfer(0, A_REC_DATA_LO | 12'h3, 32'h0, 0, 32'h0, "readout", 4'h0, 0);
    apb_expect_waits(1, "REC_DATA_LO at an unaligned address");
    apb_xfer(0, A_REC_DATA_HI | 12'h2, 32'h0, 0, 32'h0, "readout", 4'h0, 0);
    apb_expect_waits(1, "REC_DATA_HI at an unaligned address");
    pin_read(A_REC_INDEX, 32'd7, "REC_DATA_HI at an unaligned address advances the index");

    // A data read whose access phase spans the reset reads position 0.
    $display("recorder: data reads whose access phase meets the reset");
    pin_write(A_REC_INDEX, 32'd3, "index");
    setup = cycle + 20;
    fork
      apb_reset_window(setup + 1, setup + 2);
      begin
        apb_at(setup);
        apb_xfer(0, A_REC_DATA_LO, 32'h0, 0, apb_old_lo[0], "REC_DATA_LO across the reset");
      end
    join
    if (!apb_last.access_reset) apb_error("REC_DATA_LO across the reset: the reset missed the access phase");
    apb_track_reset();
    pin_read(A_REC_INDEX, 32'd0, "REC_DATA_LO across the reset leaves the index at its reset value");
    apb_wait_valley();
    pin_write(A_REC_INDEX, 32'd2, "index");
    setup = cycle + 20;
    fork
      apb_reset_window(setup + 1, setup + 5);
      begin
        apb_at(setup);
        apb_xfer(0, A_REC_DATA_HI, 32'h0, 0, apb_old_hi[0], "REC_DATA_HI across the reset");
      end
    join
    if (!apb_last.access_reset) apb_error("REC_DATA_HI across the reset: the reset missed the access phase");
    apb_track_reset();
    pin_read(A_REC_INDEX, 32'd1, "REC_DATA_HI across the reset advances the index from 0");
    apb_wait_valley();

    $display("recorder: record zeros over the same positions and read at the record writes");
    apb_check_distinct(apb_old_lo[0], "record 0 LO");
    apb_check_distinct(apb_old_lo[1], "record 1 LO");
    apb_check_distinct(apb_old_hi[2], "record 2 HI");
    apb_check_distinct(apb_old_lo[3], "record 3 LO");
    apb_check_distinct(apb_old_hi[3], "record 3 HI");
    apb_check_distinct(apb_old_hi[5], "record 5 HI");
    pin_write(A_REC_SELECT, REC_SELECT_ZERO, "select");
    apb_record_arm();

    for (int k = 0; k < 9; k++) begin
      if (k < 6) pin_write(A_REC_INDEX, 32'(k), "index");
      apex = apb_next_apex(40);
      label = $sformatf("record write %0d", k);
      case (k)
        0: begin
          // setup before the record write clock reads the old record
          apb_at(apex - 1);
          pin_read(A_REC_DATA_LO, apb_old_lo[0], {label, ", LO read in the clock before"});
          apb_expect_waits(1, label);
          pin_read(A_REC_DATA_LO, 32'h0, {label, ", LO read next"});
          apb_expect_waits(1, label);
        end
        1: begin
          apb_at(apex);
          pin_read(A_REC_DATA_LO, 32'h0, {label, ", LO read in the write clock"});
          apb_expect_waits(2, label);
          if (!apb_last.record_setup) apb_error({label, ": setup clock not seen as a record write"});
          pin_read(A_REC_DATA_LO, 32'h0, {label, ", LO read again"});
          apb_expect_waits(1, label);
        end
        2: begin
          apb_at(apex);
          pin_read(A_REC_DATA_HI, 32'h0, {label, ", HI read in the write clock"});
          apb_expect_waits(2, label);
          pin_read(A_REC_INDEX, 32'd3, {label, ", index after the HI read"});
        end
        3: begin
          apb_at(apex - 2);
          // The LO read completes in the write clock, so the HI read is set
          // up in the clock after it and reads the new record.
          pin_read(A_REC_DATA_LO, apb_old_lo[3], {label, ", LO read two clocks before"});
          apb_expect_waits(1, label);
          pin_read(A_REC_DATA_HI, 32'h0, {label, ", HI read next after the write clock"});
          apb_expect_waits(1, label);
          if (apb_last.setup != apex + 1) apb_error({label, ": the second read not set up after the write clock"});
          pin_read(A_REC_INDEX, 32'd4, {label, ", index after the HI read"});
        end
        4: begin
          // the status as it stands in the first access clock
          apb_at(apex - 3);
          pin_read_value(A_REC_STATUS, status, label);
          if (status[12:4] != 9'd4)
            apb_error($sformatf("%s: NEXT %0d with the first access clock before the write, expected 4", label,
                                status[12:4]));
          pin_read_value(A_REC_STATUS, status, label);
          if (status[12:4] != 9'd5)
            apb_error($sformatf("%s: NEXT %0d with the first access clock after the write, expected 5", label,
                                status[12:4]));
        end
        5: begin
          apb_at(apex - 1);
          pin_read_value(A_REC_STATUS, status, label);
          if (status[12:4] != 9'd5)
            apb_error($sformatf("%s: NEXT %0d with the first access clock in the write clock, expected 5", label,
                                status[12:4]));
          pin_read(A_REC_DATA_HI, 32'h0, {label, ", HI read after the status"});
          apb_expect_waits(1, label);
          pin_read(A_REC_INDEX, 32'd6, {label, ", index after the HI read"});
        end
        6: begin
          apb_at(apex);
          pin_write(A_GLB_IRQ_EN, 32'h0000_0000, {label, ", register write in the write clock"});
          apb_expect_waits(0, label);
          pin_read(A_GLB_ID, ID_VALUE, {label, ", register read next"});
          apb_expect_waits(1, label);
        end
        7: begin
          apb_at(apex);
          pin_read(A_GLB_ID, ID_VALUE, {label, ", register read in the write clock"});
          apb_expect_waits(1, label);
          pin_read(12'h31C, 32'h0, {label, ", unmapped read next"}, 1);
          apb_expect_waits(1, label);
        end
        default: begin
          apb_at(apex);
          pin_read(12'h31C, 32'h0, {label, ", unmapped read in the write clock"}, 1);
          apb_expect_waits(1, label);
          pin_read(A_REC_DATA_LO, 32'h0, {label, ", LO read next"}, 0);
        end
      endcase
    end
    apb_record_stop();
    pin_value[A_GLB_IRQ_EN] = 32'h0;
    pin_value[A_REC_SELECT] = REC_SELECT_ZERO;
    pin_value[A_REC_INDEX] = 32'd6;
    pin_read_tracked(A_REC_INDEX, "index after the recording");
    $display("  %0d errors so far", apb_errors);
  endtask

  // Once the ring has wrapped, the base B is NEXT, so a data read that waits
  // for the record write must use the advanced NEXT. The positions are
  // chosen so that no later record overwrites them before the readout.
  task automatic case_apb_wrapped();
    int index[4] = '{511, 510, 300, 100};
    bit high[4] = '{0, 1, 0, 1};
    int next[4];
    logic [31:0] got[4];
    logic [31:0] status;
    logic [31:0] new_record, old_record;
    int last;
    longint apex;
    string label;

    $display("recorder: data reads at the record write on a wrapped ring");
    pin_write(A_REC_SELECT, REC_SELECT_LIVE, "select");
    apb_record_arm();
    for (int tick = 0; tick < 515; tick += 103) begin
      apb_wait_apexes(103);
      $display("  %0d records written", tick + 103);
    end
    pin_read_value(A_REC_STATUS, status, "status");
    if (!status[2]) apb_error($sformatf("REC_STATUS %08x after 515 records, WRAPPED clear", status));
    foreach (index[j]) begin
      label = $sformatf("wrapped ring, %s read of index %0d in the write clock", high[j] ? "HI" : "LO", index[j]);
      pin_write(A_REC_INDEX, 32'(index[j]), label);
      pin_read_value(A_REC_STATUS, status, label);
      next[j] = int'(status[12:4]);
      apex = apb_next_apex(40);
      apb_at(apex);
      apb_xfer(0, high[j] ? A_REC_DATA_HI : A_REC_DATA_LO, 32'h0, 0, 32'h0, label, 4'h0, 0);
      got[j] = apb_last.rdata;
      apb_expect_waits(2, label);
      if (!apb_last.record_setup) apb_error({label, ": setup clock not seen as a record write"});
    end
    pin_read_value(A_REC_STATUS, status, "status");
    last = int'(status[12:4]);
    if (last != (next[3] + 1) % 512)
      apb_error($sformatf("wrapped ring: NEXT %0d, expected %0d", last, (next[3] + 1) % 512));

    // A reset in the wait clock of a data read that met a record write
    // leaves the read to position 0.
    label = "wrapped ring, LO read in the write clock with the reset in its wait clock";
    pin_write(A_REC_INDEX, 32'd5, label);
    apex = apb_next_apex(40);
    fork
      apb_reset_window(apex + 1, apex + 2);
      begin
        apb_at(apex);
        apb_xfer(0, A_REC_DATA_LO, 32'h0, 0, 32'h0, label, 4'h0, 0);
      end
    join
    if (!apb_last.record_setup || !apb_last.access_reset)
      apb_error({label, ": the read missed the record write or the reset"});
    apb_track_reset();
    old_record = apb_last.rdata;
    pin_read_value(A_REC_STATUS, status, label);
    if (status != 32'h0) apb_error($sformatf("%s: REC_STATUS %08x after the reset", label, status));
    pin_read_value(A_REC_DATA_LO, new_record, label);
    if (old_record !== new_record)
      apb_error($sformatf("%s: %08x, expected %08x from position 0", label, old_record, new_record));
    apb_wait_valley();

    // After the reset B is 0, so an index is a ring position.
    foreach (index[j]) begin
      label = $sformatf("wrapped ring, %s read of index %0d in the write clock", high[j] ? "HI" : "LO", index[j]);
      pin_write(A_REC_INDEX, 32'((next[j] + 1 + index[j]) % 512), label);
      pin_read_value(high[j] ? A_REC_DATA_HI : A_REC_DATA_LO, new_record, label);
      pin_write(A_REC_INDEX, 32'((next[j] + index[j]) % 512), label);
      pin_read_value(high[j] ? A_REC_DATA_HI : A_REC_DATA_LO, old_record, label);
      if (new_record == old_record)
        apb_error($sformatf("%s: positions %0d and %0d hold the same record, so B cannot be told", label,
                            (next[j] + 1 + index[j]) % 512, (next[j] + index[j]) % 512));
      if (got[j] !== new_record)
        apb_error($sformatf("%s: %08x, expected %08x from position %0d after the write (%08x before it)", label,
                            got[j], new_record, (next[j] + 1 + index[j]) % 512, old_record));
    end
    pin_write(A_REC_INDEX, 32'h0, "index");
    $display("  %0d errors so far", apb_errors);
  endtask

  // Writes to a pending bank while a commit is pending, and reads, around
  // the apex that applies it
  task automatic case_apb_commit();
    logic [31:0] active = CC_KP_RESET;
    logic [31:0] value;
    logic [31:0] refused = 32'h0002_AAAA;
    longint apex;
    string label;

    $display("commit: pending bank writes around the apex that applies the commit");
    apb_wait_valley();
    for (int round = 0; round < 6; round++) begin
      value = 32'h0000_1000 + 32'h0000_0111 * round;
      label = $sformatf("commit round %0d", round);
      pin_write(A_CC_KP, value, label);
      pin_write(A_GLB_CTRL, 32'h8, label);
      pin_write(A_CC_KP, refused, {label, ", write right after the request"}, 1);
      apb_expect_waits(0, label);
      pin_write(A_SYNC_GAIN_VA, 32'h0000_9000, {label, ", sync bank"}, 1);
      pin_write(A_OUTER_WORD1, 32'h0000_5000, {label, ", outer bank"}, 1);
      pin_write(A_MOD_GAIN_VP, 32'h0000_9000, {label, ", mod bank"}, 1);
      pin_read(A_GLB_COMMIT, 32'h1, {label, ", PENDING"});
      pin_read(A_CC_KP, value, {label, ", refused write changed nothing"});
      pin_read(A_CC_KP + ACTIVE_OFFSET, active, {label, ", active copy before the apex"});
      apex = apb_next_apex(60);
      case (round)
        0: begin
          apb_at(apex - 2);
          pin_write(A_CC_KP, refused, {label, ", access clock before the apex"}, 1);
          pin_read(A_GLB_COMMIT, 32'h0, {label, ", PENDING read from the clock after the apex"});
          if (apb_last.setup != apex) apb_error({label, ": PENDING read not set up in the apex clock"});
          pin_read(A_CC_KP + ACTIVE_OFFSET, value, {label, ", active copy after the apex"});
        end
        1: begin
          apb_at(apex - 1);
          pin_write(A_CC_KP, refused, {label, ", access clock in the apex clock"}, 1);
          pin_read(A_CC_KP + ACTIVE_OFFSET, value, {label, ", active copy right after the apex"});
          pin_read(A_CC_KP, value, {label, ", pending copy"});
        end
        2: begin
          apb_at(apex);
          pin_write(A_CC_KP, 32'h0000_2222, {label, ", access clock after the apex"});
          pin_read(A_CC_KP, 32'h0000_2222, {label, ", pending copy takes the write"});
          pin_read(A_CC_KP + ACTIVE_OFFSET, value, {label, ", active copy has the committed word"});
        end
        3: begin
          apb_at(apex - 1);
          pin_read(A_GLB_COMMIT, 32'h1, {label, ", PENDING read in the apex clock"});
          pin_read(A_CC_KP + ACTIVE_OFFSET, value, {label, ", active copy after the apex"});
        end
        4: begin
          apb_at(apex - 1);
          pin_read(A_CC_KP + ACTIVE_OFFSET, active, {label, ", active copy read in the apex clock"});
          pin_read(A_CC_KP + ACTIVE_OFFSET, value, {label, ", active copy read next"});
        end
        default: begin
          // a second request merges into the pending one
          apb_at(apex - 3);
          pin_write(A_GLB_CTRL, 32'h8, {label, ", second request"});
          pin_write(A_CC_KP, refused, {label, ", access clock in the apex clock"}, 1);
          pin_read(A_GLB_COMMIT, 32'h0, {label, ", PENDING after the apex"});
          pin_read(A_CC_KP + ACTIVE_OFFSET, value, {label, ", active copy"});
        end
      endcase
      active = value;
    end
    pin_write(A_CC_KP, CC_KP_RESET, "restore kp");

    // write the norm word back unchanged with its access clock on an apex
    pin_read_value(sdm_addr(SDM_NORM_WORD), value, "norm word");
    apex = apb_next_apex(60);
    apb_at(apex - 1);
    pin_write(sdm_addr(SDM_NORM_WORD), value, "norm word, access clock in the apex clock");
    if (apb_last.setup != apex - 1) apb_error("norm word: write not set up in the clock before the apex");
    pin_read(sdm_addr(SDM_NORM_WORD), value, "norm word after the apex");
    $display("  %0d errors so far", apb_errors);
  endtask

  // Resets in mid-transfer. The window gives the clocks of the synchronized
  // reset relative to the setup clock s.
  typedef enum int {
    KIND_READ,
    KIND_WRITE,
    KIND_UNMAPPED_READ,
    KIND_UNMAPPED_WRITE,
    KIND_BANK_WRITE
  } apb_kind_e;

  task automatic case_apb_reset();
    int windows[8][2] = '{'{0, 0}, '{0, 1}, '{1, 1}, '{2, 2}, '{1, 5}, '{-3, -1}, '{-2, 0}, '{-40, 3}};
    string names[8] = '{"setup clock", "setup and first access clock", "first access clock",
                        "second access clock", "five access clocks", "ending before the setup clock",
                        "ending in the setup clock", "from before the setup to the fourth access clock"};
    apb_kind_e kind;
    longint s;
    logic [11:0] addr;
    logic [31:0] data;
    bit expect_err;
    logic [31:0] expect_data;
    bit access_hit, setup_hit;
    string label;

    $display("reset in mid-transfer");
    for (int k = 0; k <= int'(KIND_BANK_WRITE); k++) begin
      kind = apb_kind_e'(k);
      foreach (windows[w]) begin
        label = $sformatf("%s, reset %s", kind.name(), names[w]);

        // prepare a state that the reset changes
        pin_write(A_REC_SELECT, 32'h0102_0304, label);
        if (kind == KIND_BANK_WRITE) begin
          // keep the commit pending up to the transfer
          if (apb_next_apex(0) - cycle < 200) apb_at(apb_next_apex(0) + 2);
          pin_write(A_CC_KP, 32'h0000_3333, label);
          pin_write(A_GLB_CTRL, 32'h8, label);
        end

        // transfer and reset
        s = cycle + 60;
        case (kind)
          KIND_READ: begin
            addr = A_REC_SELECT;
            data = 32'h0;
            expect_err = 0;
            expect_data = REC_SELECT_RESET;
          end
          KIND_WRITE: begin
            addr = A_REC_SELECT;
            data = 32'hCAFE_0042;
            expect_err = 0;
            expect_data = windows[w][0] > 1 ? REC_SELECT_RESET : data;
          end
          KIND_UNMAPPED_READ: begin
            addr = 12'h31C;
            data = 32'h0;
            expect_err = 1;
            expect_data = 32'h0;
          end
          KIND_UNMAPPED_WRITE: begin
            addr = 12'hC14;
            data = 32'hFFFF_FFFF;
            expect_err = 1;
            expect_data = 32'h0;
          end
          default: begin
            addr = A_CC_KP;
            data = 32'h0000_0777;
            expect_err = windows[w][0] > 1;
            expect_data = windows[w][0] > 1 ? CC_KP_RESET : data;
          end
        endcase
        fork
          apb_reset_window(s + windows[w][0], s + windows[w][1]);
          begin
            apb_at(s);
            apb_xfer(kind inside {KIND_WRITE, KIND_UNMAPPED_WRITE, KIND_BANK_WRITE}, addr, data, expect_err,
                     kind == KIND_READ ? expect_data : 32'h0, label);
          end
        join
        setup_hit = apb_last.setup_reset;
        access_hit = apb_last.access_reset;
        if (setup_hit != (windows[w][0] <= 0 && windows[w][1] >= 0) ||
            access_hit != (windows[w][1] >= 1 && (windows[w][0] <= 1 || kind inside {KIND_READ,
                                                                                         KIND_UNMAPPED_READ})))
          apb_error($sformatf("%s: reset seen in setup %b and access %b, not where placed", label, setup_hit,
                              access_hit));

        // the state after the reset
        apb_track_reset();
        do @(negedge clk); while (cycle <= s + windows[w][1]);
        case (kind)
          KIND_WRITE: pin_read(A_REC_SELECT, expect_data, {label, ", register after"});
          KIND_UNMAPPED_WRITE: pin_read(A_GLB_IRQ_EN, 32'h0, {label, ", aliased register after"});
          KIND_BANK_WRITE: begin
            pin_read(A_CC_KP, expect_data, {label, ", pending word after"});
            pin_read(A_GLB_COMMIT, 32'h0, {label, ", PENDING after"});
          end
          default: pin_read(A_REC_SELECT, REC_SELECT_RESET, {label, ", register after"});
        endcase
        apb_wait_valley();
      end
      $display("  %s: %0d reset windows, %0d errors so far", kind.name(), $size(windows), apb_errors);
    end
  endtask

  task automatic case_apb();
    longint setup;
    apb_trace = $test$plusargs("apb_trace");
    apb_track(A_GLB_IRQ_EN, 32'hFFFF_FFFF, 32'h0);
    apb_track(A_REC_SELECT, 32'hFFFF_FFFF, REC_SELECT_RESET);
    apb_track(A_REC_PRE, 32'h0000_01FF, 32'h0000_0080);
    apb_track(A_REC_INDEX, 32'h0000_01FF, 32'h0);
    apb_track(A_CC_KP, COEF_MASK, CC_KP_RESET);
    apb_track(A_CC_KI_TS, COEF_MASK, 32'h0000_0100);
    apb_track(A_CC_KP_N, COEF_MASK, 32'h0000_4000);

    // the pin history needs two clocks of reset before the monitor starts
    repeat (4) @(posedge clk);
    apb_watch = 1;

    $display("reset of 20 clocks, read of the ID while the reset is still synchronized");
    @(posedge clk);
    #1 rst_n = 1'b1;
    pin_read(A_GLB_ID, ID_VALUE, "first access");
    if (!apb_last.setup_reset || !apb_last.access_reset)
      apb_error("first access: setup and access clock should both fall in the synchronized reset");
    setup = cycle + 30;
    fork
      apb_reset_window(setup - 20, setup - 1);
      begin
        apb_at(setup);
        pin_read(A_GLB_ID, ID_VALUE, "access in the first clock after the reset");
      end
    join
    if (apb_last.setup_reset || apb_last.setup != setup)
      apb_error("access after the reset: the setup clock is not the first clock after the reset");
    apb_track_reset();
    apb_wait_valley();

    $display("host that holds the request between transfers");
    u_apb.idle_mode = HOST_HOLD;
    apb_traffic("holding");
    case_apb_recorder();
    case_apb_wrapped();
    case_apb_commit();

    $display("host that drives random values between transfers");
    u_apb.idle_mode = HOST_RANDOM;
    case_apb_reset();
    apb_traffic("random");

    $display("host that drives unknown values between transfers");
    u_apb.idle_mode = HOST_UNKNOWN;
    apb_traffic("unknown");

    $display("reset of 40 clocks with an idle bus");
    apb_plain_reset(40);
    pin_read(A_GLB_ID, ID_VALUE, "after the idle reset");
    foreach (pin_value[addr]) pin_read_tracked(addr, "reset values");

    apb_watch = 0;
    $display("APB: %0d transfers checked at the pins, %0d errors", apb_seen_count, apb_errors);
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask
