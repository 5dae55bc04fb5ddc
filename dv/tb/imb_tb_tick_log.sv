// Tick logger at the control observation points
module imb_tb_tick_log
  import imb_pkg::*;
  import imb_reg_pkg::*;
  import imb_sched_pkg::*;
#(
    parameter int unsigned LATENCY_MAX = 480,
    parameter int unsigned SYNC_REGS   = SYNC_N_REGS,
    parameter int unsigned CC_REGS     = CC_N_REGS,
    parameter int unsigned MOD_REGS    = MOD_N_REGS,
    parameter int unsigned OUTER_REGS  = OUTER_N_REGS
) (
    input logic                                     i_clk,
    input logic                                     i_start,
    input logic                                     i_apex,
    input frame_t                                   i_frame,
    input logic                                     i_run,
    input logic                                     i_tripped,
    input logic        [                 1:0]       i_outer_phase,
    input cnt_t                                     i_t_half,
    input logic        [                31:0]       i_tick,
    input logic        [ SYNC_BANK_WORDS-1:0][31:0] i_sync_bank,
    input logic        [   CC_BANK_WORDS-1:0][31:0] i_cc_bank,
    input logic        [  MOD_BANK_WORDS-1:0][31:0] i_mod_bank,
    input logic        [OUTER_BANK_WORDS-1:0][31:0] i_outer_bank,
    input logic        [ OUTER_CFG_WORDS-1:0][31:0] i_outer_cfg,
    input logic                                     i_sync_done,
    input logic                                     i_cc_done,
    input logic                                     i_mod_done,
    input logic                                     i_outer_done,
    input q_t          [       SYNC_REGS-1:0]       i_sync_reg,
    input q_t          [         CC_REGS-1:0]       i_cc_reg,
    input q_t          [        MOD_REGS-1:0]       i_mod_reg,
    input q_t          [      OUTER_REGS-1:0]       i_outer_reg,
    input logic        [                 7:0]       i_sync_flags,
    input logic        [                 7:0]       i_cc_flags,
    input logic        [                 7:0]       i_mod_flags,
    input logic        [                 7:0]       i_outer_flags,
    input outer_exp_t                               i_outer_exp,
    input outer_stat_t                              i_outer_stat,
    input logic                                     i_sup_trip_evt,
    input logic                                     i_sup_change_evt,
    input logic                                     i_shadow_req,
    input shadow_t                                  i_shadow,
    input logic        [                 7:0]       i_cmp_sat,
    input logic                                     i_shadow_load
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

  // supervisor events and trip state of the open tick
  int unsigned trip_events = 0;
  int unsigned change_events = 0;
  logic tripped_last = 1'b0;

  // OUTER_MODE as imb_cc latches it at the apex, for the cut and the PI
  logic [31:0] mode_apex = '0;

  always @(posedge i_clk) begin
    if (i_apex) mode_apex <= i_outer_cfg[0];
  end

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

  // Close the held tick with its end-of-tick supervisor record
  function automatic void put_end();
    if (held.size() == 0) return;
    put($sformatf(
        "E %0d %0d %0d %0d",
        i_outer_stat.state,
        i_outer_stat.state_ticks,
        trip_events,
        change_events
        ));
  endfunction

  function automatic void flush();
    while (held.size() > 0) $fdisplay(fd, "%s", held.pop_front());
    held_regs = 0;
  endfunction

  // The outer register record is optional, so a cut tick is kept once the
  // three units that run every tick have reported.
  task automatic close_log();
    if (fd != 0) begin
      if (held_regs >= 3) begin
        put_end();
        flush();
      end
      $fclose(fd);
    end
    held.delete();
    held_regs = 0;
    fd = 0;
    enable = 0;
  endtask

  // Pass the records by reference. A dynamic array passed by value becomes a
  // local of the clocked block, which is allocated and freed on every clock.
  function automatic void log_regs(input string unit, const ref q_t regs[],
                                   input logic [7:0] flags);
    string line;
    line = $sformatf("R %s", unit);
    foreach (regs[i]) line = {line, $sformatf(" %08x", regs[i])};
    put($sformatf("%s %02x", line, flags));
    if (unit != "outer") held_regs++;
  endfunction

  function automatic void log_bank(input string unit, const ref logic [31:0] words[]);
    string line;
    line = $sformatf("B %s", unit);
    foreach (words[i]) line = {line, $sformatf(" %08x", words[i])};
    put(line);
  endfunction

  always @(posedge i_clk) begin
    logic [31:0] words[];
    q_t regs[];
    string line;
    cycle++;

    // close the previous tick and log the frame
    if (i_start) begin
      ticks++;
      if (load_pending) missed++;
      start_at = cycle;
      load_pending = 1;
      if (enable) begin
        put_end();
        flush();
        put($sformatf("T %0d %0d %0d %0d", i_tick, i_run, i_outer_phase, i_tripped));
        line = "F";
        for (int ch = 0; ch < N_CH; ch++)
        line = {line, $sformatf(" %08x", 32'(signed'(i_frame.raw[ch])))};
        put($sformatf("%s %08x", line, i_frame.norm));
        put($sformatf("P %04x", i_t_half));
        words = new[SYNC_BANK_WORDS];
        foreach (words[i]) words[i] = i_sync_bank[i];
        log_bank("sync", words);
        words = new[CC_BANK_WORDS];
        foreach (words[i]) words[i] = i_cc_bank[i];
        log_bank("cc", words);
        words = new[MOD_BANK_WORDS];
        foreach (words[i]) words[i] = i_mod_bank[i];
        log_bank("mod", words);
        words = new[OUTER_BANK_WORDS];
        foreach (words[i]) words[i] = i_outer_bank[i];
        log_bank("outer", words);
        line = "C";
        for (int i = 0; i < OUTER_CFG_WORDS; i++) line = {line, $sformatf(" %08x", i_outer_cfg[i])};
        put(line);
        put($sformatf("A %08x", mode_apex));
        put($sformatf(
            "X %08x %08x %08x %08x %0d",
            i_outer_exp.id_p_ref,
            i_outer_exp.iq_p_ref,
            i_outer_exp.id_n_ref,
            i_outer_exp.iq_n_ref,
            i_outer_exp.ref_cur_valid
            ));
      end
      trip_events   = 0;
      change_events = 0;
    end

    // count supervisor events and log every change of the trip state
    if (i_sup_trip_evt) trip_events++;
    if (i_sup_change_evt) change_events++;
    if (!i_start && start_at >= 0 && i_tripped != tripped_last)
      put($sformatf("K %0d %0d", cycle - start_at, i_tripped));
    tripped_last = i_tripped;

    // report done clocks from F
    if (verbose && i_sync_done)
      $display("  tick %0d: sync done at F+%0d", i_tick, cycle - start_at);
    if (verbose && i_cc_done) $display("  tick %0d: cc done at F+%0d", i_tick, cycle - start_at);
    if (verbose && i_mod_done) $display("  tick %0d: mod done at F+%0d", i_tick, cycle - start_at);
    if (verbose && i_outer_done)
      $display("  tick %0d: outer done at F+%0d", i_tick, cycle - start_at);

    // log register files at each done
    if (enable && i_sync_done) begin
      regs = new[SYNC_REGS];
      foreach (regs[i]) regs[i] = i_sync_reg[i];
      log_regs("sync", regs, i_sync_flags);
    end
    if (enable && i_cc_done) begin
      regs = new[CC_REGS];
      foreach (regs[i]) regs[i] = i_cc_reg[i];
      log_regs("cc", regs, i_cc_flags);
    end
    if (enable && i_mod_done) begin
      regs = new[MOD_REGS];
      foreach (regs[i]) regs[i] = i_mod_reg[i];
      log_regs("mod", regs, i_mod_flags);
    end
    if (enable && i_outer_done) begin
      regs = new[OUTER_REGS];
      foreach (regs[i]) regs[i] = i_outer_reg[i];
      log_regs("outer", regs, i_outer_flags);
    end

    // log the compare set
    if (i_shadow_req) begin
      shadow_last = i_shadow;
      put($sformatf(
          "S %04x %04x %04x %01x %0x",
          i_shadow.cmp[0],
          i_shadow.cmp[1],
          i_shadow.cmp[2],
          i_shadow.upper,
          i_cmp_sat
          ));
    end

    // measure the latency
    if (i_shadow_load && load_pending) begin
      loads++;
      load_pending = 0;
      latency_last = int'(cycle - start_at);
      if (latency_last > latency_max) latency_max = latency_last;
      put($sformatf("L %0d", latency_last));
      if (check_latency && latency_last > LATENCY_MAX)
        fail($sformatf("tick %0d: latency %0d clocks, limit %0d", i_tick, latency_last, LATENCY_MAX
             ));
    end
  end

endmodule
