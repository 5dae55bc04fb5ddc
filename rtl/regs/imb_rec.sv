// Fault recorder
module imb_rec
  import imb_pkg::*;
  import imb_reg_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  rec_cfg_t                    i_cfg,
    input  logic                        i_start,
    input  logic                        i_stop,
    input  logic                        i_apex,
    input  logic                        i_fault_evt,
    input  sup_state_e                  i_sup_state,
    input  obs_t                        i_obs,
    input  logic                        i_rd,
    input  logic       [ REC_IDX_W-1:0] i_rd_index,
    output logic                        o_busy,
    output logic       [REC_DATA_W-1:0] o_rd_data,
    output rec_stat_t                   o_stat,
    output logic                        o_trigger_evt,
    output logic                        o_done_evt
);

  localparam logic [REC_IDX_W-1:0] LAST_POS = REC_IDX_W'(REC_DEPTH - 1);

  rec_state_e                  state_r;
  logic       [ REC_IDX_W-1:0] next_r;
  logic                        wrapped_r;
  logic       [ REC_IDX_W-1:0] trig_index_r;
  logic       [ REC_IDX_W-1:0] oldest_r;
  logic                        trig_seen_r;
  logic                        sup_normal_r;

  logic                        recording;
  logic                        write;
  logic                        leave_normal;
  logic                        trig_now;
  logic                        trig_record;
  logic       [ REC_IDX_W-1:0] trig_index;
  logic       [ REC_IDX_W-1:0] oldest;
  logic       [ REC_IDX_W-1:0] next_pos;
  logic                        last_record;
  logic       [REC_DATA_W-1:0] record;
  logic       [ REC_IDX_W-1:0] read_base;
  logic       [ REC_IDX_W-1:0] ram_addr;

  logic                        unused_cfg;
  assign unused_cfg = ^{i_cfg.reserved_pre, i_cfg.reserved_trig, i_cfg.reserved_ctrl, i_cfg.arm};

  // pick the recorded bits of each slot
  always_comb begin
    record = '0;
    for (int slot = 0; slot < REC_SLOTS; slot++) begin
      for (int code = 0; code < N_OBS; code++) begin
        if (i_cfg.select[slot] == REC_SEL_W'(code)) begin
          record[REC_SLOT_W*slot+:REC_SLOT_W] = i_obs[code][REC_SLOT_LSB+:REC_SLOT_W];
        end
      end
    end
  end

  // write one record per apex while recording
  assign recording = state_r == REC_ARMED || state_r == REC_TRIGGERED;
  assign write = i_rst_n && i_apex && recording;
  assign next_pos = next_r + 1'b1;

  // find triggers
  assign leave_normal = sup_normal_r && i_sup_state != SUP_NORMAL;
  assign trig_now = state_r == REC_ARMED && (
      (i_cfg.trig_fault && i_fault_evt) ||
      (i_cfg.trig_supervisor && leave_normal) ||
      (i_cfg.trig_host && i_cfg.trigger));
  assign trig_record = write && state_r == REC_ARMED && (trig_seen_r || trig_now);

  // place the trigger record in the ring
  always_comb begin
    if (wrapped_r || next_r >= i_cfg.pre) begin
      trig_index = i_cfg.pre;
    end else begin
      trig_index = next_r;
    end
    oldest = next_r - trig_index;
  end

  // stop once the position before the oldest record is written
  assign last_record = write && (trig_record ? next_pos == oldest :
                                 state_r == REC_TRIGGERED && next_pos == oldest_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= REC_IDLE;
      next_r       <= '0;
      wrapped_r    <= 1'b0;
      trig_index_r <= '0;
      oldest_r     <= '0;
      trig_seen_r  <= 1'b0;
      sup_normal_r <= 1'b1;
    end else begin
      sup_normal_r <= i_sup_state == SUP_NORMAL;

      // advance the ring
      if (write) begin
        next_r <= next_pos;
        if (next_r == LAST_POS) wrapped_r <= 1'b1;
      end

      // latch a trigger until its record
      if (trig_record) begin
        trig_index_r <= trig_index;
        oldest_r     <= oldest;
        trig_seen_r  <= 1'b0;
      end else if (trig_now) begin
        trig_seen_r <= 1'b1;
      end

      // step the state
      if (last_record) begin
        state_r <= REC_DONE;
      end else if (trig_record) begin
        state_r <= REC_TRIGGERED;
      end

      // Disarm or start over, after the record and trigger of this clock.
      // ARM reads 0 in DONE, so only a write of ARM = 0 leaves DONE for IDLE.
      if (i_stop) begin
        state_r     <= REC_IDLE;
        trig_seen_r <= 1'b0;
      end else if (i_start && (state_r == REC_IDLE || state_r == REC_DONE)) begin
        state_r      <= REC_ARMED;
        next_r       <= '0;
        wrapped_r    <= 1'b0;
        trig_index_r <= '0;
        trig_seen_r  <= 1'b0;
      end
    end
  end

  // Reads count from the oldest record once the ring has wrapped, and the
  // address is 0 in reset so that a read held over a reset sees position 0.
  assign read_base = wrapped_r ? next_r : '0;
  assign ram_addr  = write ? next_r : i_rst_n ? read_base + i_rd_index : '0;

  imb_ram_sp #(
      .DEPTH(REC_DEPTH),
      .WIDTH(REC_DATA_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (write || i_rd),
      .i_we   (write),
      .i_addr (ram_addr),
      .i_wdata(record),
      .o_rdata(o_rd_data)
  );

  assign o_busy = write;
  assign o_trigger_evt = trig_record;
  assign o_done_evt = last_record;

  always_comb begin
    o_stat = '0;
    o_stat.state = state_r;
    o_stat.wrapped = wrapped_r;
    o_stat.next = next_r;
    o_stat.trig_index = trig_index_r;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_no_read_in_write :
  assert property (disable iff (!i_rst_n) !(write && i_rd));

  a_write_only_while_recording :
  assert property (disable iff (!i_rst_n) write |-> i_apex && recording);

  a_trigger_only_when_armed :
  assert property (disable iff (!i_rst_n) trig_record |-> state_r == REC_ARMED);

  a_done_stops_writes :
  assert property (disable iff (!i_rst_n) state_r == REC_DONE |-> !write);

  a_trigger_index_in_window :
  assert property (disable iff (!i_rst_n) trig_record |-> trig_index <= i_cfg.pre);

  a_oldest_stable_after_trigger :
  assert property (disable iff (!i_rst_n) state_r == REC_TRIGGERED && !trig_record |=> $stable(
      oldest_r
  ) || !i_rst_n);
`endif

endmodule
