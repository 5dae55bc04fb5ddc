// Netlist host trip test
`timescale 1ns / 10ps
module tb_netlist_top;

  localparam real HALF_PERIOD = 6.25;
  localparam integer RESET_CLOCKS = 16;

  // The gate stage holds its inner gates for the maximum dead time after
  // reset, so the outputs are checked from one clock after that.
  localparam integer HOLD_CLOCKS = 256;

  localparam [11:0] GLB_ID = 12'h000;
  localparam [11:0] GLB_VERSION = 12'h004;
  localparam [11:0] GLB_CTRL = 12'h008;
  localparam [11:0] GLB_STATUS = 12'h010;
  localparam [11:0] GLB_IRQ_EN = 12'h014;
  localparam [11:0] GLB_STAT = 12'h018;
  localparam [11:0] GLB_UNMAPPED = 12'h01C;
  localparam [11:0] PWM_CFG0 = 12'h180;
  localparam [11:0] PROT_EN = 12'h200;

  localparam [31:0] ID_VALUE = 32'h494D_4250;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam [31:0] PWM_CFG0_RESET = 32'h08A0_1388;
  localparam [31:0] PROT_EN_RESET = 32'h0000_7FFE;
  localparam [31:0] STATUS_FAULT = 32'h0000_8000;
  localparam [4:0] FLT_HOST = 5'd14;
  localparam integer T_HALF = 5000;

  reg            clk = 1'b0;
  reg            rst_n = 1'b0;
  reg            psel = 1'b0;
  reg            penable = 1'b0;
  reg            pwrite = 1'b0;
  reg     [11:0] paddr = 12'h0;
  reg     [31:0] pwdata = 32'h0;
  reg     [ 3:0] pstrb = 4'h0;
  reg     [11:0] sd_data = 12'h0;
  wire           sd_clk;
  wire           pready;
  wire    [31:0] prdata;
  wire           pslverr;
  wire           irq;
  wire    [11:0] gate;
  wire           trip;
  wire           sync_out;

  integer        cycle = 0;
  integer        errors = 0;
  integer        checking = 0;
  integer        gate_rises = 0;
  integer        unknown_clocks = 0;
  integer        sync_count = 0;
  integer        sync_last = -1;
  integer        sync_period = -1;
  integer        sd_rises = 0;
  integer        sd_last = -1;
  integer        sd_period = -1;
  integer        trip_at;
  integer        start;
  reg     [31:0] data;
  reg            error_bit;
  reg            sd_clk_prev = 1'b0;

  imb_top dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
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

  // Watch the outputs in every clock once the gate hold is over
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      if ((^{gate, trip, sync_out, sd_clk, irq, pready, pslverr}) === 1'bx) begin
        unknown_clocks = unknown_clocks + 1;
        if (unknown_clocks <= 5) $display("[netlist_top] clock %0d: unknown control output", cycle);
      end
      if (gate !== 12'h0) gate_rises = gate_rises + 1;
      if (sync_out === 1'b1) begin
        if (sync_last >= 0) sync_period = cycle - sync_last;
        sync_last  = cycle;
        sync_count = sync_count + 1;
      end
      if (sd_clk === 1'b1 && sd_clk_prev === 1'b0) begin
        if (sd_last >= 0) sd_period = cycle - sd_last;
        sd_last  = cycle;
        sd_rises = sd_rises + 1;
      end
    end
    sd_clk_prev = sd_clk;
  end

  task automatic fail(input [8*64-1:0] text);
    begin
      errors = errors + 1;
      $display("[netlist_top] clock %0d: FAIL %0s", cycle, text);
    end
  endtask

  task automatic wait_clocks(input integer count);
    begin
      repeat (count) @(posedge clk);
      #1;
    end
  endtask

  // Run one APB transfer, sampling the response half a clock before the
  // edge that ends it, and wait at most 64 clocks for o_pready
  task automatic apb(input write, input [11:0] address, input [31:0] value, output [31:0] read_data,
                     output slave_error);
    integer waited;
    begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = address;
      pwdata = value;
      pstrb = write ? 4'hF : 4'h0;
      wait_clocks(1);
      penable = 1'b1;
      waited  = 0;
      @(negedge clk);
      while (pready !== 1'b1 && waited < 64) begin
        waited = waited + 1;
        @(negedge clk);
      end
      read_data   = prdata;
      slave_error = pslverr;
      if (pready !== 1'b1) fail("no o_pready within 64 clocks");
      wait_clocks(1);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  task automatic read_expect(input [11:0] address, input [31:0] mask, input [31:0] want,
                             input [8*24-1:0] name);
    begin
      apb(1'b0, address, 32'h0, data, error_bit);
      if (error_bit !== 1'b0 || (data & mask) !== want) begin
        fail(name);
        $display("[netlist_top]   %0s read %h (PSLVERR %b), expected %h under mask %h", name, data,
                 error_bit, want, mask);
      end else begin
        $display("[netlist_top] %0s reads %h", name, data);
      end
    end
  endtask

  task automatic write(input [11:0] address, input [31:0] value);
    begin
      apb(1'b1, address, value, data, error_bit);
      if (error_bit !== 1'b0) fail("PSLVERR on a mapped write");
    end
  endtask

  initial begin
    // Hold reset and check that the port refuses transfers
    $display("[netlist_top] reset for %0d clocks", RESET_CLOCKS);
    wait_clocks(RESET_CLOCKS - 1);
    if (pready !== 1'b0) fail("o_pready not low in reset");
    rst_n = 1'b1;

    // Wait out the gate hold, then watch every output
    wait_clocks(HOLD_CLOCKS + 8);
    checking = 1;
    start = cycle;

    // Read the identity and the reset values
    read_expect(GLB_ID, 32'hFFFF_FFFF, ID_VALUE, "GLB_ID");
    read_expect(GLB_VERSION, 32'hFFFF_FFFF, VERSION_VALUE, "GLB_VERSION");
    read_expect(PWM_CFG0, 32'hFFFF_FFFF, PWM_CFG0_RESET, "PWM_CFG0");
    read_expect(PROT_EN, 32'hFFFF_FFFF, PROT_EN_RESET, "PROT_EN");
    read_expect(GLB_STAT, 32'h0000_011F, 32'h0, "GLB_STAT untripped");

    // Refuse an unmapped word
    apb(1'b1, GLB_UNMAPPED, 32'hFFFF_FFFF, data, error_bit);
    if (error_bit !== 1'b1) fail("no PSLVERR on an unmapped write");
    apb(1'b0, GLB_UNMAPPED, 32'h0, data, error_bit);
    if (error_bit !== 1'b1) fail("no PSLVERR on an unmapped read");
    $display("[netlist_top] unmapped word 0x%h refused", GLB_UNMAPPED);

    // Write and read back the interrupt enable
    write(GLB_IRQ_EN, 32'hA5A5_5A5A);
    read_expect(GLB_IRQ_EN, 32'hFFFF_FFFF, 32'hA5A5_5A5A, "GLB_IRQ_EN");
    write(GLB_STATUS, 32'hFFFF_FFFF);
    write(GLB_IRQ_EN, STATUS_FAULT);
    if (irq !== 1'b0) fail("o_irq high before a fault");

    // Trip from the host
    write(GLB_CTRL, 32'h2);
    trip_at = cycle;
    wait_clocks(16);
    if (trip !== 1'b1) fail("o_trip low 16 clocks after the host trip");
    if (irq !== 1'b1) fail("o_irq low with FAULT set and enabled");
    read_expect(GLB_STAT, 32'h0000_011F, {23'h0, 1'b1, 3'h0, FLT_HOST}, "GLB_STAT tripped");
    read_expect(GLB_STATUS, STATUS_FAULT, STATUS_FAULT, "GLB_STATUS");
    $display("[netlist_top] host trip latched, o_trip and o_irq high");

    // Clear the fault and the status bit
    write(GLB_CTRL, 32'h4);
    wait_clocks(4);
    if (trip !== 1'b0) fail("o_trip high after the clear");
    read_expect(GLB_STAT, 32'h0000_0100, 32'h0, "GLB_STAT cleared");
    write(GLB_STATUS, STATUS_FAULT);
    wait_clocks(4);
    if (irq !== 1'b0) fail("o_irq high after FAULT was cleared");
    $display("[netlist_top] fault cleared, o_trip and o_irq low");

    // Run two carrier periods and time the valley pulses
    wait_clocks(4 * T_HALF + 100 - (cycle - start));
    if (sync_count < 2 || sync_period != 2 * T_HALF) fail("o_sync not every 2 T_HALF clocks");
    if (sd_rises < 100 || sd_period != 4) fail("o_sd_clk not i_clk divided by four");
    if (gate_rises != 0) fail("a gate rose with the gates disabled");
    if (unknown_clocks != 0) fail("unknown control outputs");
    $display("[netlist_top] %0d o_sync pulses %0d clocks apart, o_sd_clk period %0d clocks",
             sync_count, sync_period, sd_period);

    if (errors == 0) $display("[netlist_top] PASS after %0d clocks", cycle);
    else $display("[netlist_top] FAIL: %0d errors", errors);
    $finish;
  end

endmodule
