# Unit timing at 80 MHz

# system clock
create_clock -name clk -period 12.5 [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Clock at the chip's clock pin, ahead of the whole clock tree, for the ports
# that are pins of the chip
create_clock -name chip_clk -period 12.5
set_clock_uncertainty 0.25 [get_clocks chip_clk]

# Budget terms (ns)
set period 12.5
set uncertainty 0.25
set flop 1.0
set hold 0.0

# Glue allowances (ns) for the gates of imb_top and imb_ctrl and the wires
# between units, added to the budget of the driving output
set glue {
  wire 0.5
  gate 0.8
  los 1.0
  run 0.9
  cordic 1.5
  reset 1.2
}

# Output budgets of every unit, in ns after the unit's own clock edge. A port
# that is not listed is driven by a flop, or by one gate after flops, and has
# the flop budget. An input takes the budget of the output that drives it
# plus the glue allowance of the connection, given as "name allowance
# budget".
set budgets {
  imb_sdm {
    o_sat o_stat 2.0
    # wires from the pin synchronizers across the unit
    o_bits 3.0
    o_bit_push 2.8
    i_to_apex wire 3.0
  }
  imb_pwm {
    # count to the apex and peak compare after the flops
    o_to_apex o_apex_peak 3.0
    i_shadow_wr wire 3.0
    i_trip wire 3.5
  }
  imb_seq {
    o_stat o_outer_phase 1.5
    # load strobe follows the apex input
    o_shadow_wr 3.0
    i_cc_done wire 2.5
    i_shadow_req wire 2.5
  }
  imb_prot {
    # trip state and fault flags are decoded after the flops
    o_tripped 3.0
    o_gate_block 3.5
    # status, fault and refusal events follow the inputs in the same clock
    o_stat 6.0
    o_clear_refused_evt 6.5
    o_fault_evt 7.4
    i_bits wire 3.0
    i_bit_push wire 2.8
    i_sat wire 2.0
    i_run run 3.5
    i_los_evt los 1.0
  }
  imb_rec {
    # busy follows the apex, the events the fault event in the same clock
    o_busy 4.0
    o_trigger_evt o_done_evt 10.5
    # read data comes from the macro, 6.42 to 6.56 ns after its clock (slow)
    o_rd_data 7.0
    i_rd wire 6.0
    i_obs wire 6.0
    i_fault_evt wire 7.4
  }
  imb_regs {
    # recorder read strobe is decoded from the APB pins
    o_rec_rd 6.0
    i_evt gate 1.0
    i_evt[5] gate 2.5
    i_evt[10] gate 3.0
    i_evt[15] wire 7.4
    i_evt[16] wire 6.5
    i_evt[20:19] wire 10.5
    i_evt[22:21] gate 3.5
    i_glb_stat i_prot_stat wire 6.0
    i_rec_busy wire 4.0
    i_rec_data wire 7.0
    i_sdm_stat wire 2.0
    i_seq_stat wire 1.5
  }
  imb_sync {
    # CORDIC operands are selected from the engine registers
    o_cordic_req o_cordic_mode o_cordic_x o_cordic_y o_cordic_z 5.0
    i_cordic_valid gate 1.0
    i_run run 3.5
  }
  imb_cc {
    # done and cut flags are decoded after the flops
    o_done 2.5
    o_exp[7:6] 3.5
    # cut tick is the reference tick of imb_outer, passed through
    o_exp[16:9] 3.0
    i_run run 3.5
  }
  imb_mod {
    # shadow request and saturation are decoded after the flops
    o_shadow_req o_cmp_sat 2.5
    # CORDIC operands are selected from the engine registers
    o_cordic_req o_cordic_mode o_cordic_x o_cordic_y o_cordic_z 5.0
    i_cc_exp[7:6] wire 3.5
    i_cc_exp[16:9] wire 3.0
    i_run run 3.5
  }
  imb_outer {
    i_outer_phase wire 1.5
    i_cc_done wire 2.5
    i_tripped wire 3.0
    i_cc_exp[16:9] wire 3.0
    i_cc_exp[7:6] wire 3.5
    i_run run 3.5
  }
  imb_cordic {
    # request merge of imb_ctrl, selected by the request of imb_sync
    i_req i_owner i_mode i_x i_y i_z cordic 5.0
  }
}

# Hold contracts other than the reference edge, in ns after the unit's own
# clock edge. The recorder events pass several gates after the flops, so the
# unit guarantees that they hold that long, and the arm flop of imb_regs,
# which has no setup room for a delay cell at the end of the longest chain,
# relies on it.
set holds {
  imb_rec {
    o_trigger_evt o_done_evt 0.3
  }
  imb_regs {
    i_evt[20:19] 0.3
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

# Pick the clock pin of the flop whose name sorts first.
# Unit port delays are launched and captured at the propagated clock arrival
# on this pin, because the chip's clock tree must balance the flops of
# neighbouring units with this unit's flops within the clock uncertainty.
set reference {}
set reference_name {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {$reference eq {} || [string compare $name $reference_name] < 0} {
    set reference $pin
    set reference_name $name
  }
}
if {$reference eq {}} {
  error "unit.sdc: [current_design] has no flop to reference its ports to"
}

# Set the input delays of ports from a driver budget and an allowance
proc budget_inputs {ports budget hold reference} {
  set_input_delay -max $budget -clock clk -reference_pin $reference $ports
  set_input_delay -min $hold -clock clk -reference_pin $reference $ports
}

# Set the output delays of ports from their budget
# The unit's hold check adds the uncertainty, so the minimum delay is the
# uncertainty less the hold time to keep the data exactly that long.
proc budget_outputs {ports budget hold reference period uncertainty} {
  set_output_delay -max [expr {$period - $uncertainty - $budget}] -clock clk \
    -reference_pin $reference $ports
  set_output_delay -min [expr {$uncertainty - $hold}] -clock clk \
    -reference_pin $reference $ports
}

# default budgets
set data_inputs [all_inputs -no_clocks]
set unit_inputs [ports_except $data_inputs [concat $chip_inputs i_rst_n]]
set unit_outputs [ports_except [all_outputs] $chip_outputs]
if {[llength $unit_inputs]} {
  budget_inputs $unit_inputs [expr {$flop + [dict get $glue wire]}] $hold $reference
}
if {[llength $unit_outputs]} {
  budget_outputs $unit_outputs $flop $hold $reference $period $uncertainty
}

# reset from the synchronizer flop of imb_top
set reset [get_ports -quiet i_rst_n]
if {[llength $reset]} {
  budget_inputs $reset [expr {$flop + [dict get $glue reset]}] $hold $reference
}

# budgets of this unit
set unit [current_design]
if {[dict exists $budgets $unit]} {
  set names {}
  set allowance {}
  foreach word [regsub -all -line {^\s*#.*$} [dict get $budgets $unit] {}] {
    if {[dict exists $glue $word]} {
      set allowance [dict get $glue $word]
      continue
    }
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
        if {$allowance eq {}} {
          error "unit.sdc: $unit gives input $name no glue allowance"
        }
        budget_inputs $ports [expr {$word + $allowance}] $hold $reference
      } else {
        budget_outputs $ports $word $hold $reference $period $uncertainty
      }
    }
    set names {}
    set allowance {}
  }
}

# hold contracts of this unit
if {[dict exists $holds $unit]} {
  set names {}
  foreach word [dict get $holds $unit] {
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
        set_input_delay -min $word -clock clk -reference_pin $reference $ports
      } else {
        set_output_delay -min [expr {$uncertainty - $word}] -clock clk \
          -reference_pin $reference $ports
      }
    }
    set names {}
  }
}

# chip pins
foreach name $chip_inputs {
  set ports [port_group $name]
  if {[llength $ports]} {
    set_input_delay -max 3.0 -clock chip_clk $ports
    set_input_delay -min 0.5 -clock chip_clk $ports
  }
}
foreach name [concat $chip_outputs $chip_unit_outputs] {
  set ports [port_group $name]
  if {[llength $ports]} {
    set_output_delay -max 3.0 -clock chip_clk -add_delay $ports
    set_output_delay -min 0.0 -clock chip_clk -add_delay $ports
  }
}

# port drive and load
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]
