// Netlist reset from X
`timescale 1ns / 10ps
module tb_netlist_x;

  localparam real HALF_PERIOD = 6.25;
  localparam int unsigned SYNC_CLOCKS = 3;

  // Start the check one clock after the gate stage releases its hold, which
  // lasts the maximum dead time (255 clocks) after reset. From X the inner
  // gates are unknown until then.
  localparam int unsigned HOLD_CLOCKS = 256;

  reg            clk = 1'b0;
  reg            rst_n = 1'b0;
  reg     [11:0] sd_data = 12'h0;
  wire           sd_clk;
  wire           pready;
  wire    [31:0] prdata;
  wire           pslverr;
  wire           irq;
  wire    [11:0] gate;
  wire           trip;
  wire           sync_out;

  integer        reset_clocks;
  integer        check_clocks;
  integer        cycle;
  integer        errors;
  integer        data_unknown;
  integer        last_unknown;

  imb_top dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (1'b0),
      .i_penable(1'b0),
      .i_pwrite (1'b0),
      .i_paddr  (12'h0),
      .i_pwdata (32'h0),
      .i_pstrb  (4'h0),
      .i_pprot  (3'h0),
      .o_pready (pready),
      .o_prdata (prdata),
      .o_pslverr(pslverr),
      .o_irq    (irq),
      .o_sd_clk (sd_clk),
      .i_sd_clk (sd_clk),
      .i_sd_data(sd_data),
      .o_gate   (gate),
      .i_desat  (6'h0),
      .i_trip_n (1'b1),
      .o_trip   (trip),
      .i_sync   (1'b0),
      .o_sync   (sync_out)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // Toggle the modulator bits on the returned modulator clock
  always @(negedge sd_clk) sd_data <= ~sd_data;

  // Flag an unknown control output
  task automatic check_outputs;
    begin
      if ((^gate) === 1'bx) report("o_gate", {20'h0, gate});
      if (trip === 1'bx) report("o_trip", 32'(trip));
      if (sync_out === 1'bx) report("o_sync", 32'(sync_out));
      if (sd_clk === 1'bx) report("o_sd_clk", 32'(sd_clk));
      if (irq === 1'bx) report("o_irq", 32'(irq));
      if (pready === 1'bx) report("o_pready", 32'(pready));
      if (pslverr === 1'bx) report("o_pslverr", 32'(pslverr));
      if ((^prdata) === 1'bx) data_unknown = data_unknown + 1;
    end
  endtask

  task automatic report(input [8*9-1:0] name, input [31:0] value);
    begin
      last_unknown = cycle;
      if (cycle >= HOLD_CLOCKS) begin
        errors = errors + 1;
        if (errors <= 10) $display("[netlist_x] clock %0d: %0s unknown (%b)", cycle, name, value);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 32;
    if (!$value$plusargs("check_clocks=%d", check_clocks)) check_clocks = 12000;
    errors = 0;
    data_unknown = 0;
    last_unknown = -1;

    // Hold reset from the unknown start
    $display("[netlist_x] reset for %0d clocks from X", reset_clocks);
    repeat (reset_clocks) @(posedge clk);
    #1 rst_n = 1'b1;

    // Wait for the reset synchronizer, then check every clock after the hold
    repeat (SYNC_CLOCKS) @(posedge clk);
    $display("[netlist_x] checking outputs from clock %0d to %0d after reset", HOLD_CLOCKS,
             check_clocks);
    for (cycle = 0; cycle < check_clocks; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs();
    end

    $display("[netlist_x] last unknown control output at clock %0d after reset", last_unknown);
    if (data_unknown > 0) begin
      $display("[netlist_x] note: o_prdata unknown in %0d clocks", data_unknown);
    end
    if (errors == 0 && cycle == check_clocks) begin
      $display("[netlist_x] PASS: every control output known after the gate hold");
    end else begin
      $display("[netlist_x] FAIL: %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule
