// Register map at the pins of imb_top
module tb_top_regmap;

  import imb_tb_pkg::*;

  localparam int unsigned N_WORDS = 1024;
  localparam int unsigned RESET_CLOCKS = 400;

  // Addresses that the stimulus must treat apart. The expected values of
  // every word come from the documents, in test.py.
  localparam logic [11:0] GLB_CTRL = 12'h008;
  localparam logic [11:0] GLB_COMMIT = 12'h00C;
  localparam logic [11:0] GLB_STATUS = 12'h010;
  localparam logic [11:0] PWM_STAT0 = 12'h188;
  localparam logic [11:0] REC_DATA_LO = 12'h314;
  localparam logic [11:0] REC_DATA_HI = 12'h318;
  localparam logic [11:0] PENDING_FIRST = 12'h400;
  localparam logic [11:0] PENDING_LAST = 12'h7FC;
  localparam logic [11:0] ACTIVE_OFFSET = 12'h400;
  localparam logic [31:0] CTRL_COMMIT = 32'h0000_0008;

  // drive the clock and reset pin
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle++;

  // instantiate the chip
  logic psel, penable, pwrite, pready, pslverr, irq;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic sd_clk_out, sd_clk_ret;
  logic [11:0] sd_data;
  logic [11:0] gate;
  logic trip, sync_out;

  imb_top u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_pprot  (pprot),
      .o_pready (pready),
      .o_prdata (prdata),
      .o_pslverr(pslverr),
      .o_irq    (irq),
      .o_sd_clk (sd_clk_out),
      .i_sd_clk (sd_clk_ret),
      .i_sd_data(sd_data),
      .o_gate   (gate),
      .i_desat  (6'b0),
      .i_trip_n (1'b1),
      .o_trip   (trip),
      .i_sync   (1'b0),
      .o_sync   (sync_out)
  );

  // attach the host and the modulators at zero input
  imb_tb_apb_host #(
      .TIMEOUT(4000)
  ) u_apb (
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

  real zero_x[12] = '{default: 0.0};

  imb_tb_sdm_bank u_sdm (
      .i_clk    (clk),
      .i_sd_clk (sd_clk_out),
      .i_x      (zero_x),
      .o_sd_clk (sd_clk_ret),
      .o_sd_data(sd_data)
  );

  int log_fd = 0;
  longint release_cycle = 0;
  longint valley_cycle = 0;
  bit mapped[N_WORDS];
  logic [31:0] first_read[N_WORDS];

  // count and log the valleys that o_sync marks
  int unsigned valleys = 0;
  always @(posedge clk) begin
    if (sync_out && rst_n && log_fd != 0) begin
      valleys++;
      valley_cycle = cycle;
      $fdisplay(log_fd, "valley %0d", cycle - release_cycle);
    end
  end

  // Assertions wait until the reset has reached every unit, because the
  // flops hold random values until the synchronized reset arrives.
  initial begin
    $assertoff;
    repeat (4) @(posedge clk);
    $asserton;
  end

  function automatic logic [11:0] word_addr(int word);
    return 12'(4 * word);
  endfunction

  function automatic bit is_pending(logic [11:0] addr);
    return addr >= PENDING_FIRST && addr <= PENDING_LAST;
  endfunction

  // Log one transfer. The time is counted in clocks from the release of
  // the reset pin.
  task automatic read_log(string tag, logic [11:0] addr, output logic [31:0] data, output logic err);
    u_apb.transfer(1'b0, addr, 32'h0, 4'h0, data, err);
    $fdisplay(log_fd, "%s R %03x %08x %0d %0d", tag, addr, data, err, cycle - release_cycle);
  endtask

  task automatic write_log(string tag, logic [11:0] addr, logic [31:0] data, output logic err);
    logic [31:0] rdata;
    u_apb.transfer(1'b1, addr, data, 4'hf, rdata, err);
    $fdisplay(log_fd, "%s W %03x %08x %0d %0d", tag, addr, data, err, cycle - release_cycle);
  endtask

  // read every word address in ascending order
  task automatic sweep(string tag, bit mapped_only);
    logic [31:0] data;
    logic err;
    for (int word = 0; word < N_WORDS; word++) begin
      if (mapped_only && !mapped[word]) continue;
      if (mapped_only && (word_addr(word) == REC_DATA_LO || word_addr(word) == REC_DATA_HI)) continue;
      read_log(tag, word_addr(word), data, err);
      if (tag == "reset") begin
        mapped[word] = !err;
        first_read[word] = data;
      end
    end
  endtask

  // Write one pattern with a read before and after it, logged as one line.
  // The data words of the recorder are written but not read, because a
  // read of the high word moves the record index.
  task automatic probe(logic [11:0] addr, logic [31:0] pattern, logic [3:0] strb = 4'hf);
    logic [31:0] old_data, new_data, rdata;
    logic berr, werr, aerr;
    bit recorder_data = addr == REC_DATA_LO || addr == REC_DATA_HI;
    old_data = '0;
    new_data = '0;
    berr = 1'b0;
    aerr = 1'b0;
    if (!recorder_data) u_apb.transfer(1'b0, addr, 32'h0, 4'h0, old_data, berr);
    u_apb.transfer(1'b1, addr, pattern, strb, rdata, werr);
    if (!recorder_data) u_apb.transfer(1'b0, addr, 32'h0, 4'h0, new_data, aerr);
    $fdisplay(log_fd, "mask %03x %08x %0d %08x %x %0d %08x %0d", addr, old_data, berr, pattern, strb, werr, new_data,
              aerr);
  endtask

  // Write all ones, all zeros, a walking one, a walking zero and all ones
  // through each byte strobe, then restore the word as reset left it. The
  // commit request of GLB_CTRL is left to the commit step.
  task automatic probe_word(int word);
    logic [11:0] addr = word_addr(word);
    logic [31:0] keep = 32'hFFFF_FFFF;
    logic err;
    if (addr == GLB_CTRL) keep = ~CTRL_COMMIT;
    probe(addr, 32'hFFFF_FFFF & keep);
    probe(addr, 32'h0000_0000);
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (!keep[bit_index]) continue;
      probe(addr, 32'h1 << bit_index);
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (!keep[bit_index]) continue;
      probe(addr, ~(32'h1 << bit_index) & keep);
    end
    for (int lane = 0; lane < 4; lane++) begin
      probe(addr, 32'h0000_0000);
      probe(addr, 32'hFFFF_FFFF & keep, 4'(1 << lane));
    end
    if (addr != GLB_STATUS) write_log("restore", addr, first_read[word], err);
  endtask

  // read each mapped word at its three unaligned byte addresses
  task automatic sweep_unaligned();
    logic [31:0] data;
    logic err;
    for (int word = 0; word < N_WORDS; word++) begin
      if (!mapped[word] || word_addr(word) == REC_DATA_LO || word_addr(word) == REC_DATA_HI) continue;
      for (int offset = 0; offset < 4; offset++) read_log("unaligned", word_addr(word) | 12'(offset), data, err);
    end
  endtask

  // give each pending word its own value for the commit
  function automatic logic [31:0] commit_value(logic [11:0] addr);
    return (32'(addr) * 32'h9E37_79B1) ^ 32'h5AC3_A53C;
  endfunction

  initial begin
    logic [31:0] data;
    logic err;
    longint request_cycle;
    int polls;
    int unsigned seen;

    log_fd = $fopen("regmap.log", "w");
    if (log_fd == 0) fail("cannot open regmap.log");
    $display("[top_regmap] holding reset for %0d clocks", RESET_CLOCKS);
    repeat (RESET_CLOCKS) @(posedge clk);
    #1 rst_n = 1'b1;
    release_cycle = cycle;

    // read the PWM status inside its internal reset, then every address
    read_log("hold", PWM_STAT0, data, err);
    $display("[top_regmap] reset values of all %0d word addresses", N_WORDS);
    sweep("reset", 0);

    // Stop the modulator clock, so that no frame starts the datapath or
    // an auto-offset run while the words hold test patterns. The stage
    // trips on the missing clock, which the register map does not see.
    u_sdm.stop_clock = 1;
    $display("[top_regmap] write patterns to every mapped word");
    for (int word = 0; word < N_WORDS; word++) begin
      if (mapped[word]) probe_word(word);
      if (word % 256 == 255) $display("[top_regmap]   up to 0x%03x", word_addr(word));
    end

    $display("[top_regmap] read every mapped word at its unaligned addresses");
    sweep_unaligned();

    // access the unmapped addresses between two snapshots
    $display("[top_regmap] write and read every unmapped address");
    sweep("before", 1);
    for (int word = 0; word < N_WORDS; word++) begin
      if (mapped[word]) continue;
      write_log("unmapped", word_addr(word), 32'hFFFF_FFFF, err);
      write_log("unmapped", word_addr(word) | 12'h3, commit_value(word_addr(word)), err);
      read_log("unmapped", word_addr(word) | 12'h2, data, err);
    end
    sweep("after", 1);

    // fill the pending banks
    $display("[top_regmap] commit a new value into every pending word");
    for (int word = 0; word < N_WORDS; word++) begin
      if (!mapped[word] || !is_pending(word_addr(word))) continue;
      write_log("fill", word_addr(word), commit_value(word_addr(word)), err);
    end

    // request the commit just after a valley, so the next apex is the peak
    seen = valleys;
    while (valleys < seen + 2) @(posedge clk);
    $fdisplay(log_fd, "request after valley %0d", valley_cycle - release_cycle);
    write_log("commit", GLB_CTRL, CTRL_COMMIT, err);
    request_cycle = cycle;
    read_log("commit", GLB_CTRL, data, err);
    read_log("commit", GLB_COMMIT, data, err);
    write_log("locked", PENDING_FIRST, ~commit_value(PENDING_FIRST), err);
    for (int word = 0; word < N_WORDS; word++) begin
      if (!mapped[word] || !is_pending(word_addr(word))) continue;
      read_log("waiting", word_addr(word) + ACTIVE_OFFSET, data, err);
    end

    // poll PENDING until the apex clears it
    polls = 0;
    do begin
      read_log("poll", GLB_COMMIT, data, err);
      polls++;
      if (cycle - request_cycle > 100_000) fail("PENDING still set 100,000 clocks after the commit");
    end while (data[0] !== 1'b0);
    $display("[top_regmap] commit applied %0d clocks after the request, %0d polls", cycle - request_cycle, polls);
    read_log("applied", GLB_STATUS, data, err);
    for (int word = 0; word < N_WORDS; word++) begin
      if (!mapped[word] || !is_pending(word_addr(word))) continue;
      read_log("applied", word_addr(word), data, err);
      read_log("applied", word_addr(word) + ACTIVE_OFFSET, data, err);
    end

    $fdisplay(log_fd, "end %0d", u_apb.transfers);
    $fclose(log_fd);
    $display("[top_regmap] %0d transfers in %0d clocks", u_apb.transfers, cycle - release_cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
