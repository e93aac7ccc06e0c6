# Timing constraints of the detector, the channel estimator and each unit laid out alone (ASAP7 libraries count in picoseconds)
set clock_port clk_i
set reset_port rst_ni
set clock_period 1667
# The flow names the top in DESIGN_NAME
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
} else {
  set design [current_design]
}

create_clock -name clk_i -period $clock_period [get_ports $clock_port]
# Hold compares launch and capture on the same edge, where the clock's jitter cancels, so hold keeps only
# a margin for the skew that the extracted clock tree may still be off by
set_clock_uncertainty -setup 50 [get_clocks clk_i]
set_clock_uncertainty -hold 20 [get_clocks clk_i]

# Port delays count from the clock's arrival at one flop of the design, at each corner, because the
# neighbours sit on the same clock tree. Memory macros are passed over, as the tree reaches them early.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match {*u_macro/*} [get_full_name $pin]]} {
    set reference_pin $pin
    break
  }
}
if {$reference_pin eq ""} {
  error "no flop to time the ports from"
}

# Port budgets
# A unit gets the budget at each port that the top gives it. An input driven straight from a flop of
# another unit arrives at 15% of the period, and one that passes logic on its way at 50%. An output
# leaves its receiver the rest of the period, so it must settle by 15% where it comes straight from a
# flop (85% output delay) and by 50% where it passes logic. The credit to the vector ingress and its
# allocation back to the output buffer pass logic in both units within one cycle, so the credit must
# arrive by 25% and the allocation by 45%. Pins of the chip keep 30% each way. An input
# between units may change 1% of the period after the edge (a flop's clock-to-output time at the fast
# corner), so an output must hold that long. A pin of the chip holds 5% of the period, an input and an
# output alike, and every output's minimum delay is negative, so that it sets a hold check after the edge.
array set max_share {flop 0.15 logic 0.50 credit 0.25 allocation 0.45 chip 0.30}
array set min_share {flop 0.01 logic 0.01 credit 0.01 allocation 0.01 chip 0.05}

# Ports of each unit that are pins of the chip or pass logic, by bus name; all others meet flops
set chip_ports {}
set logic_ports {}
set credit_ports {}
set allocation_ports {}
switch -glob -- $design {
  dh_mimo_top -
  dh_est_top {
    set chip_ports *
  }
  dh_small_units {
    set chip_ports {rst_ni s_y_tvalid_i s_y_tready_o s_y_tdata_i s_y_tuser_i s_y_tlast_i s_chan_tvalid_i
      s_chan_tready_o s_chan_tdata_i s_chan_tuser_i s_chan_tlast_i paddr_i psel_i penable_i pwrite_i pwdata_i
      pstrb_i pprot_i prdata_o pready_o pslverr_o irq_o}
    set logic_ports {start_allowed_i vec_err_i ev_no_set_i ev_vec_tone_i ev_unwritten_i}
    set credit_ports {credit_ok_i}
    set allocation_ports {alloc_o}
  }
  dh_out_fifo {
    set chip_ports {m_llr_tvalid_o m_llr_tready_i m_llr_tdata_o m_llr_tkeep_o m_llr_tuser_o m_llr_tlast_o}
    set credit_ports {credit_ok_o}
    set allocation_ports {alloc_i}
  }
  dh_chan_preproc {
    set logic_ports {rec_o rec_tone_o busy_o}
  }
  dh_chan_store {
    set logic_ports {rec_i rec_tone_i busy_i start_allowed_o rsp_rec_o ev_no_set_o ev_tone_o ev_unwritten_o
      vec_err_o}
  }
  dh_rotate_preest {
    set logic_ports {rec_i}
  }
  dh_tree_layer* -
  dh_soft_out {
  }
  dh_est_small_units {
    set chip_ports {rst_ni paddr_i psel_i penable_i pwrite_i pwdata_i pstrb_i pprot_i prdata_o pready_o pslverr_o
      irq_o}
    set logic_ports {tmap_wr_o tmap_busy_i}
  }
  dh_est_ingress {
    set chip_ports {s_fft_tvalid_i s_fft_tready_o s_fft_tdata_i s_fft_tuser_i s_fft_tlast_i}
    set logic_ports {tmap_wr_i tmap_busy_o slot_alloc_o slot_release_o ctx_take_o ctx_oldest_o
      train_valid_o train_ready_i train_desc_o data_ready_i}
  }
  dh_est_slots {
    # Read data is registered after the macros and their read mux, so it leaves from flops
    set logic_ports {alloc_i release_ingress_i ch_rd_en_i ph_rd_en_i ph_rd_addr_i dp_rd_en_i}
  }
  dh_est_channel {
    set chip_ports {m_chan_tvalid_o m_chan_tready_i m_chan_tdata_o m_chan_tuser_o m_chan_tlast_o}
    set logic_ports {train_valid_i train_ready_o train_desc_i ctx_oldest_i tmap_wr_i tmap_busy_i rd_en_o
      set_sent_o}
  }
  dh_est_phase {
    set logic_ports {data_ready_o ctx_take_i rd_en_o rd_addr_o rot_ready_i}
  }
  dh_est_rotate {
    set chip_ports {m_y_tvalid_o m_y_tready_i m_y_tdata_o m_y_tuser_o m_y_tlast_o commit_i}
    # The ready is the inverse of a flop, which counts as a gate
    set logic_ports {rot_ready_o set_sent_i ctx_take_i rd_en_o}
  }
  default {
    error "no port budgets for design $design"
  }
}

# Every named bus must exist, so that a renamed port cannot fall back to the flop budget
foreach name [concat $chip_ports $logic_ports $credit_ports $allocation_ports] {
  if {$name ne "*" && [llength [get_ports -quiet $name]] == 0} {
    error "no port $name on design $design"
  }
}

# Kind of each named bus, flop for the rest
set kinds [dict create]
foreach kind {chip logic credit allocation} {
  foreach name [set ${kind}_ports] {
    dict set kinds $name $kind
  }
}

proc port_kind {port kinds} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
  if {[dict exists $kinds *]} {
    return chip
  }
  if {[dict exists $kinds $bus]} {
    return [dict get $kinds $bus]
  }
  return flop
}

foreach port [delete_from_list [all_inputs] [get_ports $clock_port]] {
  set kind [port_kind $port $kinds]
  set_input_delay -max [expr {$max_share($kind) * $clock_period}] -clock clk_i -reference_pin $reference_pin $port
  set_input_delay -min [expr {$min_share($kind) * $clock_period}] -clock clk_i -reference_pin $reference_pin $port
}
foreach port [all_outputs] {
  set kind [port_kind $port $kinds]
  if {$kind eq "chip"} {
    set_output_delay -max [expr {$max_share(chip) * $clock_period}] -clock clk_i -reference_pin $reference_pin $port
  } else {
    set_output_delay -max [expr {(1.0 - $max_share($kind)) * $clock_period}] -clock clk_i -reference_pin $reference_pin $port
  }
  set_output_delay -min [expr {-$min_share($kind) * $clock_period}] -clock clk_i -reference_pin $reference_pin $port
}

# The chip's reset pin (of each top and of its small units) only reaches the asynchronous inputs of the
# reset synchronizer, whose release is retimed to the clock inside, so no path from the pin is timed.
# Another unit's reset comes from that synchronizer and fans out to every flop unbuffered until
# placement, so it is left untimed here and timed from the clock tree step on by the layout settings.
set_false_path -from [get_ports $reset_port]
