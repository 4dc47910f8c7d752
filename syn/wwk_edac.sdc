# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2500

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# CLOCK UNCERTAINTY
# Setup keeps 1 % of the period for the jitter of the clock source, and hold keeps 10 ps for
# on-chip variation of the tree. Neither synthesis nor the corners of layout model these.
set_clock_uncertainty -setup 25 [get_clocks clk_i]
set_clock_uncertainty -hold 10 [get_clocks clk_i]

# PORT GROUPS
set data_inputs [get_ports {req_i* req_valid_i rsp_ready_i apb_req_i*}]
set reset_input [get_ports rst_ni]
set data_outputs [all_outputs]

# INPUT DELAYS
# A request is encoded as it enters the input register, and the response handshake and APB
# request are read in the cycle they arrive, so the host and the APB bridge are given 35 % of
# the period, as at the router's ports.
set input_max [expr {0.35 * $clock_period}]
set input_min 25  ;# clock-to-output of a driving flop at the fast corner

set_input_delay -max $input_max -clock clk_i $data_inputs
set_input_delay -min $input_min -clock clk_i $data_inputs
set_input_delay -max $input_max -clock clk_i $reset_input
set_input_delay -min $input_min -clock clk_i $reset_input

# INPUT DRIVE
# The host and the APB master are logic of the same library, so every input but the clock sees
# the slew of a small RVT buffer rather than an ideal edge.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_input

# OUTPUT DELAYS
set output_max [expr {0.35 * $clock_period}]
set output_min -20  ;# hold time of the receiving flop

set_output_delay -max $output_max -clock clk_i $data_outputs
set_output_delay -min $output_min -clock clk_i $data_outputs

# OUTPUT LOAD
# A receiving buffer (0.5 fF at its input) behind some 20 um of wire at the platform's 0.17 fF/um.
# Capacitance is in fF, the unit of the libraries.
set_load 4 $data_outputs

# EXCEPTIONS
# Synthesis does not time rst_ni, because its net is unbuffered before placement and the
# integrator releases it synchronously. Layout sets WWK_TIME_RESET to 1, so that recovery and
# removal are timed on the buffered net behind the clock tree, with the port delays above.
if {![info exists ::env(WWK_TIME_RESET)] || $::env(WWK_TIME_RESET) ne "1"} {
  set_false_path -from $reset_input
}
