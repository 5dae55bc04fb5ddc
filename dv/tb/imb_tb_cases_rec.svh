// Recorder data read timing at the pins

  // Slots va, theta, vb and theta, so both data words move in every tick.
  localparam logic [31:0] REC_READ_SELECT = 32'h1901_1900;
  localparam int REC_READ_RECORDS = 30;
  localparam int REC_READ_ROUNDS = 24;

  int rec_read_first_pass;
  int rec_read_second_pass;
  int unsigned rec_read_plain_reads = 0;
  int unsigned rec_read_write_reads = 0;
  int unsigned rec_read_write_placed = 0;
  int unsigned rec_read_reset_reads = 0;

  // Judge o_prdata in every clock that completes no read, apart from the
  // monitor of the APB case. An access clock in reset is left out, because
  // the register page leaves o_prdata undefined while a transfer waits for
  // the reset.
  bit rec_read_watch = 0;
  int unsigned rec_read_clocks = 0;
  int unsigned rec_read_wait_clocks = 0;

  always @(negedge clk) begin
    bit waits_for_reset;
    if (rec_read_watch) begin
      waits_for_reset = !apb_pin_history[1] && psel === 1'b1 && penable === 1'b1;
      rec_read_clocks++;
      if (!(psel === 1'b1 && penable === 1'b1 && pready === 1'b1) && !waits_for_reset) begin
        if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b0 && rec_data_addr(paddr)) rec_read_wait_clocks++;
        if (prdata !== 32'h0)
          apb_error($sformatf("PRDATA %08x in clock %0d, which completes no read", prdata, cycle));
      end
    end
  end

  // expected data word of one logged apex
  function automatic logic [31:0] rec_read_word(int note, bit high);
    int low_code = int'(REC_READ_SELECT[16*int'(high)+:8]);
    int high_code = int'(REC_READ_SELECT[16*int'(high)+8+:8]);
    if (note >= apex_log.size()) fail($sformatf("record of apex %0d asked for before it was logged", note));
    return {rec_slot(apex_log[note], high_code), rec_slot(apex_log[note], low_code)};
  endfunction

  function automatic logic [31:0] rec_read_old(int position, bit high);
    return rec_read_word(rec_read_first_pass + position, high);
  endfunction

  function automatic logic [31:0] rec_read_new(int position, bit high);
    return rec_read_word(rec_read_second_pass + position, high);
  endfunction

  // Read one data word and check it against a position of the first or
  // second recording, along with its setup clock (if given) and its wait
  // clocks, 2 when the setup clock writes a record and 1 otherwise. The
  // record is looked up after the read, because the apex of a read that
  // meets the write is logged only at the end of its setup clock.
  task automatic rec_read_check(bit high, bit second, int position, bit on_write, longint setup, string label);
    int waits = on_write ? 2 : 1;
    logic [31:0] expect_data;
    apb_xfer(0, high ? A_REC_DATA_HI : A_REC_DATA_LO, 32'h0, 0, 32'h0, label, 4'h0, 0);
    expect_data = second ? rec_read_new(position, high) : rec_read_old(position, high);
    if (apb_last.rdata !== expect_data)
      apb_error($sformatf("%s: read returned %08x, expected %08x from position %0d of the %s recording", label,
                          apb_last.rdata, expect_data, position, second ? "second" : "first"));
    if (setup >= 0 && apb_last.setup != setup)
      apb_error($sformatf("%s: setup in clock %0d, placed in %0d", label, apb_last.setup, setup));
    if (apb_last.record_setup != on_write)
      apb_error($sformatf("%s: the setup clock %s a record write clock", label,
                          apb_last.record_setup ? "is" : "is not"));
    apb_expect_waits(waits, label);
    if (on_write) rec_read_write_placed++;
    if (apb_last.record_setup) rec_read_write_reads++;
    else rec_read_plain_reads++;
  endtask

  task automatic rec_read_index(int index, string label);
    pin_read(A_REC_INDEX, 32'(index), {label, ", REC_INDEX"});
  endtask

  // the two records must differ, or the check cannot tell which was read
  function automatic void rec_read_distinct(logic [31:0] one, logic [31:0] other, string label);
    if (one == other) apb_error($sformatf("%s: both records hold %08x, so the read order cannot be told", label, one));
  endfunction

  // Read back the first recording with plain reads: every record twice
  // through REC_DATA_LO, then REC_DATA_HI, which moves to the next one.
  task automatic rec_read_readout(int records);
    string label;
    pin_write(A_REC_INDEX, 32'h0, "readout");
    for (int p = 0; p < records; p++) begin
      label = $sformatf("first recording, record %0d", p);
      rec_read_check(0, 0, p, 0, -1, {label, ", LO"});
      rec_read_check(0, 0, p, 0, -1, {label, ", LO again"});
      rec_read_check(1, 0, p, 0, -1, {label, ", HI"});
      if (p > 0) begin
        rec_read_distinct(rec_read_old(p - 1, 0), rec_read_old(p, 0), {label, ", LO of the record before"});
        rec_read_distinct(rec_read_old(p - 1, 1), rec_read_old(p, 1), {label, ", HI of the record before"});
      end
    end
    rec_read_index(records, "after the readout");

    // the same record through an unaligned address
    pin_write(A_REC_INDEX, 32'd7, "unaligned");
    apb_xfer(0, A_REC_DATA_LO | 12'h3, 32'h0, 0, rec_read_old(7, 0), "record 7, LO at an unaligned address");
    apb_expect_waits(1, "record 7, LO at an unaligned address");
    apb_xfer(0, A_REC_DATA_HI | 12'h1, 32'h0, 0, rec_read_old(7, 1), "record 7, HI at an unaligned address");
    apb_expect_waits(1, "record 7, HI at an unaligned address");
    rec_read_index(8, "after the unaligned reads");
  endtask

  // One round of reads placed around the apex that writes position k of
  // the second recording over record k of the first.
  task automatic rec_read_round(int round);
    longint apex;
    int k;
    logic [31:0] status;
    string label;

    apex = apb_next_apex(80);
    apb_at(apex - 60);
    k = apex_log.size() - rec_read_second_pass;
    label = $sformatf("round %0d, position %0d", round, k);
    pin_read_value(A_REC_STATUS, status, label);
    if (int'(status[12:4]) != k || status[1:0] != 2'd1)
      apb_error($sformatf("%s: REC_STATUS %08x, expected ARMED with NEXT %0d", label, status, k));

    case (round % 8)
      0: begin
        // the read is made in the setup clock, before the write
        pin_write(A_REC_INDEX, 32'(k), label);
        apb_at(apex - 1);
        rec_read_check(0, 0, k, 0, apex - 1, {label, ", LO set up in the clock before the write"});
        rec_read_check(0, 1, k, 0, apex + 2, {label, ", LO read next"});
        rec_read_index(k, label);
      end
      1: begin
        pin_write(A_REC_INDEX, 32'(k), label);
        apb_at(apex);
        rec_read_check(0, 1, k, 1, apex, {label, ", LO set up in the write clock"});
        rec_read_check(0, 1, k, 0, apex + 4, {label, ", LO read again"});
        rec_read_index(k, label);
      end
      2: begin
        pin_write(A_REC_INDEX, 32'(k), label);
        apb_at(apex);
        rec_read_check(1, 1, k, 1, apex, {label, ", HI set up in the write clock"});
        rec_read_index(k + 1, label);
      end
      3: begin
        // back to back, the second read lands on the write
        pin_write(A_REC_INDEX, 32'(k), label);
        apb_at(apex - 3);
        rec_read_check(0, 0, k, 0, apex - 3, {label, ", LO set up three clocks before the write"});
        rec_read_check(1, 1, k, 1, apex, {label, ", HI read next, in the write clock"});
        rec_read_index(k + 1, label);
      end
      4: begin
        // index write completing in the clock before the write
        apb_at(apex - 2);
        pin_write(A_REC_INDEX, 32'(k), {label, ", index written two clocks before the write"});
        apb_expect_waits(0, label);
        rec_read_check(1, 1, k, 1, apex, {label, ", HI read next, in the write clock"});
        rec_read_check(0, 0, k + 1, 0, apex + 4, {label, ", LO of the next record"});
        rec_read_index(k + 1, label);
      end
      5: begin
        pin_write(A_REC_INDEX, 32'(k), label);
        apb_at(apex - 3);
        pin_read_value(A_REC_STATUS, status, label);
        if (int'(status[12:4]) != k)
          apb_error($sformatf("%s: NEXT %0d in the clock before the write, expected %0d", label, status[12:4], k));
        rec_read_check(0, 1, k, 1, apex, {label, ", LO read next, in the write clock"});
        pin_read_value(A_REC_STATUS, status, label);
        if (int'(status[12:4]) != k + 1)
          apb_error($sformatf("%s: NEXT %0d after the write, expected %0d", label, status[12:4], k + 1));
      end
      6: begin
        // the HI read completes in the write clock, so the next record is old
        pin_write(A_REC_INDEX, 32'(k), label);
        apb_at(apex - 2);
        rec_read_check(1, 0, k, 0, apex - 2, {label, ", HI set up two clocks before the write"});
        rec_read_check(0, 0, k + 1, 0, apex + 1, {label, ", LO of the next record"});
        rec_read_index(k + 1, label);
      end
      default: begin
        // a read of another position waits the same
        pin_write(A_REC_INDEX, 32'(k + 1), label);
        apb_at(apex);
        rec_read_check(0, 0, k + 1, 1, apex, {label, ", LO of the next record in the write clock"});
        rec_read_check(1, 0, k + 1, 0, apex + 4, {label, ", HI of the next record"});
        rec_read_index(k + 2, label);
      end
    endcase
    rec_read_distinct(rec_read_old(k, 0), rec_read_new(k, 0), {label, ", LO"});
    rec_read_distinct(rec_read_old(k, 1), rec_read_new(k, 1), {label, ", HI"});
  endtask

  // Data reads whose access phase meets the reset complete in the first or
  // second clock after it and read position 0.
  task automatic rec_read_resets();
    longint apex;
    longint setup;
    int k;
    string label;

    label = "HI set up in the write clock, reset in its wait clocks";
    apex = apb_next_apex(80);
    apb_at(apex - 60);
    k = apex_log.size() - rec_read_second_pass;
    if (k < 1) apb_error($sformatf("%s: position 0 not yet written", label));
    pin_write(A_REC_INDEX, 32'(k), label);
    fork
      apb_reset_window(apex + 1, apex + 2);
      begin
        apb_at(apex);
        apb_xfer(0, A_REC_DATA_HI, 32'h0, 0, rec_read_new(0, 1), label);
      end
    join
    if (!apb_last.record_setup || !apb_last.access_reset)
      apb_error({label, ": the read missed the record write or the reset"});
    rec_read_reset_reads++;
    rec_read_index(1, label);
    pin_read(A_REC_STATUS, 32'h0, {label, ", REC_STATUS"});
    apb_wait_valley();

    label = "LO set up in mid-tick, reset in its first access clock";
    pin_write(A_REC_INDEX, 32'd5, label);
    setup = cycle + 20;
    fork
      apb_reset_window(setup + 1, setup + 1);
      begin
        apb_at(setup);
        apb_xfer(0, A_REC_DATA_LO, 32'h0, 0, rec_read_new(0, 0), label);
      end
    join
    if (apb_last.record_setup || !apb_last.access_reset)
      apb_error({label, ": the read met a record write or missed the reset"});
    rec_read_reset_reads++;
    rec_read_index(0, label);

    label = "HI set up in mid-tick, reset from the setup to the second access clock";
    pin_write(A_REC_INDEX, 32'd9, label);
    setup = cycle + 20;
    fork
      apb_reset_window(setup, setup + 2);
      begin
        apb_at(setup);
        apb_xfer(0, A_REC_DATA_HI, 32'h0, 0, rec_read_new(0, 1), label);
      end
    join
    if (!apb_last.setup_reset || !apb_last.access_reset)
      apb_error({label, ": the reset missed the setup or the access phase"});
    rec_read_reset_reads++;
    rec_read_index(1, label);
    apb_wait_valley();
  endtask

  task automatic case_rec_read();
    logic [31:0] status;
    int records;

    apb_trace = $test$plusargs("apb_trace");
    repeat (4) @(posedge clk);
    apb_watch = 1;
    rec_read_watch = 1;

    $display("reset and first access");
    pulse_reset(20);
    pin_read(A_GLB_ID, ID_VALUE, "first access");
    apb_wait_valley();

    $display("first recording of %0d ticks, REC_SELECT %08x", REC_READ_RECORDS, REC_READ_SELECT);
    pin_write(A_REC_SELECT, REC_READ_SELECT, "select");
    apb_record_arm();
    rec_read_first_pass = apex_log.size();
    apb_wait_apexes(REC_READ_RECORDS);
    apb_record_stop();
    pin_read_value(A_REC_STATUS, status, "status after the stop");
    records = int'(status[12:4]);
    if (status[1:0] != 2'd0 || status[2] || records < REC_READ_RECORDS)
      apb_error($sformatf("REC_STATUS %08x after %0d records and a stop", status, REC_READ_RECORDS));
    if (apex_log.size() - rec_read_first_pass != records)
      apb_error($sformatf("%0d apexes logged while recording, NEXT %0d", apex_log.size() - rec_read_first_pass, records));
    if (records < REC_READ_ROUNDS + 2) fail($sformatf("only %0d records to overwrite", records));

    $display("plain reads of the %0d records", records);
    rec_read_readout(records);
    $display("  %0d plain reads, %0d errors so far", rec_read_plain_reads, apb_errors);

    $display("second recording over the first, reads placed around %0d record writes", REC_READ_ROUNDS);
    apb_record_arm();
    rec_read_second_pass = apex_log.size();
    for (int round = 0; round < REC_READ_ROUNDS; round++) begin
      rec_read_round(round);
      if (round % 8 == 7) $display("  round %0d: %0d reads met a record write, %0d errors so far", round,
                                   rec_read_write_reads, apb_errors);
    end

    $display("data reads across the reset");
    rec_read_resets();

    rec_read_watch = 0;
    apb_watch = 0;
    $display("recorder reads: %0d plain, %0d set up in a record write clock, %0d across a reset", rec_read_plain_reads,
             rec_read_write_reads, rec_read_reset_reads);
    $display("PRDATA judged in %0d clocks, %0d wait clocks of data reads", rec_read_clocks, rec_read_wait_clocks);
    $display("APB: %0d transfers checked at the pins, %0d errors", apb_seen_count, apb_errors);
    if (rec_read_write_reads != rec_read_write_placed)
      fail($sformatf("%0d reads met a record write, %0d were placed there", rec_read_write_reads, rec_read_write_placed));
    if (error_count > 0) fail($sformatf("%0d checks failed", error_count));
  endtask
