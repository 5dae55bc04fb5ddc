// Tick logger at the control observation points
module imb_tb_tick_log
  import imb_pkg::*;
  import imb_reg_pkg::*;
#(
    parameter int unsigned LATENCY_MAX = 480
) (
    input logic                                 i_clk,
    input logic                                 i_start,
    input frame_t                               i_frame,
    input logic                                 i_run,
    input logic [1:0]                           i_outer_phase,
    input cnt_t                                 i_t_half,
    input logic [31:0]                          i_tick,
    input logic [SYNC_BANK_WORDS-1:0][31:0]     i_sync_bank,
    input logic [  CC_BANK_WORDS-1:0][31:0]     i_cc_bank,
    input logic [ MOD_BANK_WORDS-1:0][31:0]     i_mod_bank,
    input logic                                 i_sync_done,
    input logic                                 i_cc_done,
    input logic                                 i_mod_done,
    input q_t   [                63:0]          i_sync_reg,
    input q_t   [                63:0]          i_cc_reg,
    input q_t   [                63:0]          i_mod_reg,
    input logic [                 7:0]          i_sync_flags,
    input logic [                 7:0]          i_cc_flags,
    input logic [                 7:0]          i_mod_flags,
    input logic                                 i_shadow_req,
    input shadow_t                              i_shadow,
    input logic [                 7:0]          i_cmp_sat,
    input logic                                 i_shadow_load
);

  import imb_tb_pkg::*;

  int fd = 0;
  bit enable = 0;
  bit check_latency = 1;
  bit verbose = 0;
  int unsigned ticks = 0;
  int unsigned loads = 0;
  int unsigned missed = 0;
  int latency_last = -1;
  int latency_max = -1;
  longint cycle = 0;
  longint start_at = -1;
  bit load_pending = 0;
  shadow_t shadow_last;

  task automatic open_log(string path);
    fd = $fopen(path, "w");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    enable = 1;
    seen_start = 0;
  endtask

  // Lines of the open tick are held back until the tick is complete, so a
  // log that a reset or the end of the run cuts short ends with a whole tick.
  string held[$];
  int held_regs = 0;

  // Records of a tick that began before the log was opened are dropped
  bit seen_start = 0;

  function automatic void put(string line);
    if (line.substr(0, 0) == "T") seen_start = 1;
    if (enable && seen_start) held.push_back(line);
  endfunction

  function automatic void flush();
    while (held.size() > 0) $fdisplay(fd, "%s", held.pop_front());
    held_regs = 0;
  endfunction

  task automatic close_log();
    if (fd != 0) begin
      if (held_regs == 3) flush();
      $fclose(fd);
    end
    held.delete();
    held_regs = 0;
    fd = 0;
    enable = 0;
  endtask

  function automatic void log_regs(string unit, q_t [63:0] regs, logic [7:0] flags);
    string line;
    line = $sformatf("R %s", unit);
    for (int i = 0; i < 64; i++) line = {line, $sformatf(" %08x", regs[i])};
    put($sformatf("%s %02x", line, flags));
    held_regs++;
  endfunction

  function automatic void log_bank(string unit, int n, logic [31:0] words[64]);
    string line;
    line = $sformatf("B %s", unit);
    for (int i = 0; i < n; i++) line = {line, $sformatf(" %08x", words[i])};
    put(line);
  endfunction

  always @(posedge i_clk) begin
    logic [31:0] words[64];
    string line;
    cycle++;

    // log the frame
    if (i_start) begin
      ticks++;
      if (load_pending) missed++;
      start_at = cycle;
      load_pending = 1;
      if (enable) begin
        flush();
        put($sformatf("T %0d %0d %0d", i_tick, i_run, i_outer_phase));
        line = "F";
        for (int ch = 0; ch < N_CH; ch++)
          line = {line, $sformatf(" %08x", 32'(signed'(i_frame.raw[ch])))};
        put($sformatf("%s %08x", line, i_frame.norm));
        put($sformatf("P %04x", i_t_half));
        for (int i = 0; i < SYNC_BANK_WORDS; i++) words[i] = i_sync_bank[i];
        log_bank("sync", SYNC_BANK_WORDS, words);
        for (int i = 0; i < CC_BANK_WORDS; i++) words[i] = i_cc_bank[i];
        log_bank("cc", CC_BANK_WORDS, words);
        for (int i = 0; i < MOD_BANK_WORDS; i++) words[i] = i_mod_bank[i];
        log_bank("mod", MOD_BANK_WORDS, words);
      end
    end

    // report done clocks from F
    if (verbose && i_sync_done) $display("  tick %0d: sync done at F+%0d", i_tick, cycle - start_at);
    if (verbose && i_cc_done) $display("  tick %0d: cc done at F+%0d", i_tick, cycle - start_at);
    if (verbose && i_mod_done) $display("  tick %0d: mod done at F+%0d", i_tick, cycle - start_at);

    // log register files at each done
    if (enable && i_sync_done) log_regs("sync", i_sync_reg, i_sync_flags);
    if (enable && i_cc_done) log_regs("cc", i_cc_reg, i_cc_flags);
    if (enable && i_mod_done) log_regs("mod", i_mod_reg, i_mod_flags);

    // log the compare set
    if (i_shadow_req) begin
      shadow_last = i_shadow;
      put($sformatf("S %04x %04x %04x %01x %0x", i_shadow.cmp[0], i_shadow.cmp[1], i_shadow.cmp[2],
                    i_shadow.upper, i_cmp_sat));
    end

    // measure the latency
    if (i_shadow_load && load_pending) begin
      loads++;
      load_pending = 0;
      latency_last = int'(cycle - start_at);
      if (latency_last > latency_max) latency_max = latency_last;
      put($sformatf("L %0d", latency_last));
      if (check_latency && latency_last > LATENCY_MAX)
        fail($sformatf("tick %0d: latency %0d clocks, limit %0d", i_tick, latency_last,
                       LATENCY_MAX));
    end
  end

endmodule
