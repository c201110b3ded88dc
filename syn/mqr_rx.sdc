# times are in picoseconds, the unit of the ASAP7 cell libraries
set clock_period 3255

create_clock -name clk -period $clock_period [get_ports clk]

# The same file constrains the whole build and each unit of the layout. A
# port of mqr_rx keeps its name in the unit that owns it, so a port named
# like one of the block's is external, and every other port lies between two
# units. Budgets are fractions of the period.

# the logic outside the block takes up to 30% of the period at every port
set external_share 0.30

# Between units, a driver's output is due at its group's fraction and the
# receiver takes it as arriving one top share later, so every net between
# two units, and every chain of feed-throughs across units, fits one period.
# The top share covers the top's wires and the OR of the busy flags in
# mqr_rx. syn/pnr_budget_check.py evaluates this file on the ports of every
# unit and fails where the two delays of a net between units add up to less
# than one period.
set top_share 0.05

# Most outputs leave a register through a few gates (under 750 ps in
# synthesis), and the widest input logic after a default port takes about
# 1,100 ps, so the default splits the rest of the period about evenly.
set default_due 0.40

# The groups below differ from the default. A combinational path from an
# input to an output of one unit (a feed-through) gets the difference of
# their fractions.
#   The control unit's outputs leave its registers directly (about 120 ps
#   in synthesis). The RE buffer forms rb_slot_free, the equalizer
#   s_ch_ready and the arbiter its readies from them, and the tracking
#   unit's cfg_freq_init and the demapper's cfg_llr_scale start paths of
#   about 1,700 ps.
set early_ports {cfg_* ctx_*}
set early_due 0.15
#   Stream fields that the receiver's ready is formed from (demapper to
#   output arbiter, where two carriers add the tag and RE count to it, and
#   interpolator to equalizer, up to 650 ps from the register in
#   synthesis), the channel exponents, from which the
#   equalizer's SFBC sequencer takes about 1,900 ps with four antennas, and
#   the tracking unit's rate code, from which the front end's search timer
#   takes about 1,700 ps.
set forward_ports {m_dm_valid m_dm_eos m_dm_ctx m_dm_user m_dm_left
                   s_dm_valid s_dm_eos s_dm_ctx s_dm_user s_dm_left
                   m_ch_eos m_ch_tag s_ch_eos s_ch_tag m_ch_h_exp s_ch_h_exp
                   m_ch_y_exp s_ch_y_exp trk_rate}
set forward_due 0.30
#   Readies gated by rst_n or formed from the incoming beat, the RE buffer's
#   slot flags formed from cfg_epoch and cfg_input_en, the arbiter's context
#   release formed from the incoming beat, and the interpolator's estimate
#   read, whose address takes about 1,600 ps in synthesis. Each receiver
#   takes them into registers or the estimate store's macros in under 650 ps.
set late_ports {s_td_ready m_td_ready s_fe_ready m_fe_ready s_re_ready
                m_re_ready s_ch_ready m_ch_ready s_eq_ready m_eq_ready
                s_dm_ready m_dm_ready rb_slot_free arb_ctx_free
                arb_ctx_free_ctx est_rd_en est_rd_addr}
set late_due 0.60

# minimum delays: each side takes the other as adding nothing, so a hold
# requirement is met inside the receiving unit alone
set port_delay_min 0

set external_ports [get_ports -quiet {rst_n s_axis_rx_* m_axis_llr_* s_axil_* irq}]
set data_inputs [all_inputs -no_clocks]
# every unit has ports of the control unit's and the block has none
set unit_run [expr {[llength [get_ports -quiet $early_ports]] > 0}]

proc set_port_budget {ports input_delay output_delay} {
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max $input_delay -clock clk $port
    } else {
      set_output_delay -max $output_delay -clock clk $port
    }
  }
}

proc set_group_budget {ports due} {
  global clock_period top_share
  set_port_budget $ports \
    [expr {($due + $top_share) * $clock_period}] \
    [expr {(1.0 - $due) * $clock_period}]
}

set_input_delay -min $port_delay_min -clock clk $data_inputs
set_output_delay -min $port_delay_min -clock clk [all_outputs]

set_group_budget [concat $data_inputs [all_outputs]] $default_due
set_group_budget [get_ports -quiet $early_ports] $early_due
set_group_budget [get_ports -quiet $forward_ports] $forward_due
set_group_budget [get_ports -quiet $late_ports] $late_due

# a unit run also charges the top's wires to the block's ports
set external_delay [expr {($external_share + $unit_run * $top_share) * $clock_period}]
set_port_budget $external_ports $external_delay $external_delay
