# Unit timing at 80 MHz

# system clock
create_clock -name clk -period 12.5 [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Clock of the flops in the neighbouring units. Its source latency bounds the
# clock tree insertion delay of every unit (0.17 ns at the macro of imb_rec,
# fast corner, to 1.46 ns in imb_regs, slow corner), so that a port path is
# launched or captured as far from the unit's own tree as a neighbour can be.
create_clock -name unit_clk -period 12.5
set_clock_uncertainty 0.25 [get_clocks unit_clk]
set early 0.15
set late 1.60
set_clock_latency -source -early $early [get_clocks unit_clk]
set_clock_latency -source -late $late [get_clocks unit_clk]

# Budget terms (ns). The glue allowance covers the gates of imb_top and
# imb_ctrl between units (at most two) and the wires between units.
set period 12.5
set uncertainty 0.25
set glue 0.5
set hold 0.3
set flop 0.8

# Output budgets of every unit, in ns after the late edge of unit_clk. A port
# that is not listed is driven by a flop and has the flop budget. An input
# takes the budget of the output that drives it, plus the glue allowance.
set budgets {
  imb_sdm {
    # wires from the pin synchronizers across the unit
    o_bits o_bit_push 2.2
    i_to_apex 2.2
  }
  imb_pwm {
    # count to the apex is subtracted after the flops
    o_to_apex 2.2
    # unconnected in imb_top, compare after the flops
    o_apex_peak 3.2
    i_shadow_wr 2.4
    i_trip 3.2
  }
  imb_seq {
    # load strobe follows the apex input
    o_shadow_wr 2.4
    i_cc_done i_shadow_req 1.6
  }
  imb_prot {
    # trip state and fault flags are decoded after the flops
    o_tripped 2.0
    o_gate_block 3.2
    # status, fault and refusal events follow the inputs in the same clock
    o_stat 5.5
    o_clear_refused_evt 6.2
    o_fault_evt 7.1
    i_bits i_bit_push 2.2
    i_run 3.2
  }
  imb_rec {
    # busy and events follow the apex and the fault event in the same clock
    o_busy 2.4
    o_trigger_evt o_done_evt 10.2
    # read data comes from the macro, 6.42 to 6.56 ns after its clock (slow)
    o_rd_data 5.6
    i_rd 3.4
    i_obs 5.5
    i_fault_evt 7.1
  }
  imb_regs {
    # recorder read strobe is decoded from the APB pins
    o_rec_rd 3.4
    i_rec_busy 2.4
    i_glb_stat i_prot_stat 5.5
    i_rec_data 5.6
    i_evt[20:19] 10.2
    i_evt[15] 7.1
    i_evt[16] 6.2
    i_evt[10] 2.0
    i_evt[5] 1.6
  }
  imb_sync {
    # CORDIC operands are selected from the engine registers
    o_cordic_req o_cordic_mode o_cordic_x o_cordic_y o_cordic_z 3.5
    i_run 3.2
  }
  imb_cc {
    # done and cut flags are decoded after the flops
    o_done o_exp[7:6] 1.6
    # cut tick is the reference tick of imb_outer, passed through
    o_exp[16:9] 2.2
    i_run 3.2
  }
  imb_mod {
    # shadow request and saturation are decoded after the flops
    o_shadow_req o_cmp_sat 1.6
    # CORDIC operands are selected from the engine registers
    o_cordic_req o_cordic_mode o_cordic_x o_cordic_y o_cordic_z 3.5
    i_cc_exp[7:6] 1.6
    i_cc_exp[16:9] 2.2
    i_run 3.2
  }
  imb_outer {
    i_cc_done i_cc_exp[7:6] 1.6
    i_tripped 2.0
    i_cc_exp[16:9] 2.2
    i_run 3.2
  }
  imb_cordic {
    i_req i_owner i_mode i_x i_y i_z 3.5
  }
}

# Ports of the unit that are pins of the chip keep the chip's port constraints.
# o_gate also drives imb_prot and keeps its unit budget as well.
set chip_inputs {i_psel i_penable i_pwrite i_paddr i_pwdata i_pstrb i_pprot}
set chip_outputs {o_pready o_prdata o_pslverr o_irq o_sd_clk o_sync o_trip}
set chip_unit_outputs {o_gate}

# Return the ports of a group: a bus, a bit range of a bus or a single bit
proc port_group {name} {
  if {[regexp {^(\w+)\[(\d+):(\d+)\]$} $name -> bus high low]} {
    set names {}
    for {set bit $low} {$bit <= $high} {incr bit} {
      lappend names "$bus\[$bit\]"
    }
    return [get_ports -quiet $names]
  }
  return [get_ports -quiet $name]
}

# Return the ports whose group is not in a list
proc ports_except {ports names} {
  set kept {}
  foreach port $ports {
    if {[regsub {\[.*} [get_full_name $port] {}] ni $names} {
      lappend kept $port
    }
  }
  return $kept
}

# default budgets
set data_inputs [all_inputs -no_clocks]
set unit_inputs [ports_except $data_inputs $chip_inputs]
set unit_outputs [ports_except [all_outputs] $chip_outputs]
if {[llength $unit_inputs]} {
  set_input_delay -max [expr {$flop + $glue}] -clock unit_clk $unit_inputs
  set_input_delay -min $hold -clock unit_clk $unit_inputs
}
if {[llength $unit_outputs]} {
  set_output_delay -max [expr {$period - $uncertainty - $flop - ($late - $early)}] \
    -clock unit_clk $unit_outputs
  set_output_delay -min [expr {$late - $early + $uncertainty - $hold}] -clock unit_clk \
    $unit_outputs
}

# budgets of this unit
set unit [current_design]
if {[dict exists $budgets $unit]} {
  set names {}
  foreach word [regsub -all -line {^\s*#.*$} [dict get $budgets $unit] {}] {
    if {![string is double -strict $word]} {
      lappend names $word
      continue
    }
    foreach name $names {
      set ports [port_group $name]
      if {[llength $ports] == 0} {
        error "unit.sdc: $unit has no port $name"
      }
      if {[string match i_* $name]} {
        set_input_delay -max [expr {$word + $glue}] -clock unit_clk $ports
      } else {
        set_output_delay -max [expr {$period - $uncertainty - $word - ($late - $early)}] \
          -clock unit_clk $ports
      }
    }
    set names {}
  }
}

# chip pins
foreach name $chip_inputs {
  set ports [port_group $name]
  if {[llength $ports]} {
    set_input_delay -max 3.0 -clock clk $ports
    set_input_delay -min 0.5 -clock clk $ports
  }
}
foreach name [concat $chip_outputs $chip_unit_outputs] {
  set ports [port_group $name]
  if {[llength $ports]} {
    set_output_delay -max 3.0 -clock clk -add_delay $ports
    set_output_delay -min 0.0 -clock clk -add_delay $ports
  }
}

# port drive and load
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]
