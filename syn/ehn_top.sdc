# Slice top-level constraints

# Times are in ps and loads in fF, the units of the ASAP7 libraries
set clock_period 1739

# Clock
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Port clock
# The partners' flops are clocked by trees built like this slice's own, which
# are as slow or as fast as it at each corner. In the layout netlist the port
# delays therefore count from the clock's arrival at the link's outbound REQ
# valid register, which the router times at each corner (the last layout's
# tree reached its registers 537 to 632 ps after the clock port at the slow
# corner and 322 to 388 ps at the fast one). A single latency for both corners
# left the outputs short of hold at the fast corner.
# Synthesis reads these constraints before that register is named, so there
# the port delays count from a virtual clock with the tree's expected latency
# of 485 ps. The clock gets the same latency while it is ideal, which also
# holds in the layout until the tree is built.
set clock_latency 485
set_clock_latency $clock_latency [get_clocks i_clk]
set port_reference [get_pins -quiet {u_top/u_link.tx_flitv_r[0]$_SDFF_PP0_/CLK}]
if {[llength $port_reference] > 0} {
  set port_clock [list -clock i_clk -reference_pin $port_reference]
} else {
  create_clock -name io_clk -period $clock_period
  set_clock_latency -source $clock_latency [get_clocks io_clk]
  set port_clock [list -clock io_clk]
}

# Port groups
set mesh_inputs [get_ports {i_rxreq_flit* i_rxrsp_flit* i_rxdat_flit* i_tx*_lcrdv}]
set mesh_outputs [get_ports {o_rx*_lcrdv o_txreq_flit* o_txrsp_flit* o_txsnp_flit* o_txdat_flit*}]
set strap_inputs [get_ports {i_node_id* i_slice_idx*}]
set apb_inputs [get_ports {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]
set apb_outputs [get_ports {o_prdata* o_pready o_pslverr}]
set status_outputs [get_ports {o_err_irq}]

# RAM ports, which ehn_slice has inside with the RAMs
set ram_inputs [get_ports -quiet {i_sf_rdata* i_sfp_rdata* i_slct_rdata* i_slcp_rdata* i_slcd_rdata* i_db_rdata*}]
set ram_outputs [get_ports -quiet {o_sf_* o_sfp_* o_slct_* o_slcp_* o_slcd_* o_db_*}]

# Mesh and status ports
# Mesh partners are flops on the same clock, and each side of a link gets 40%
# of the period. The minimum delays stand for a fast clock-to-output at the
# inputs and the partner's hold time at the outputs.
set_input_delay {*}$port_clock -max [expr {0.40 * $clock_period}] $mesh_inputs
set_input_delay {*}$port_clock -min 20 $mesh_inputs
set_output_delay {*}$port_clock -max [expr {0.40 * $clock_period}] $mesh_outputs
set_output_delay {*}$port_clock -min -10 $mesh_outputs
set_output_delay {*}$port_clock -max [expr {0.40 * $clock_period}] $status_outputs
set_output_delay {*}$port_clock -min -10 $status_outputs

# Reset and straps
set_input_delay {*}$port_clock -max [expr {0.30 * $clock_period}] [get_ports i_rst_n]
set_input_delay {*}$port_clock -min 20 [get_ports i_rst_n]
set_input_delay {*}$port_clock -max [expr {0.40 * $clock_period}] $strap_inputs
set_input_delay {*}$port_clock -min 20 $strap_inputs

# APB
# The bridge gets 30% at each end. Reads are decoded from the address
# captured in the setup phase and the read data leaves a register.
set_input_delay {*}$port_clock -max [expr {0.30 * $clock_period}] $apb_inputs
set_input_delay {*}$port_clock -min 20 $apb_inputs
set_output_delay {*}$port_clock -max [expr {0.30 * $clock_period}] $apb_outputs
set_output_delay {*}$port_clock -min -10 $apb_outputs

# SRAM macro ports
# Read data leaves a macro 218 ps after its clock at the slow corner, plus the
# route, and no sooner than 100 ps at the fast one. A macro pin needs 50 ps of
# setup and 50 ps of hold.
if {[llength $ram_inputs] > 0} {
  set_input_delay {*}$port_clock -max 300 $ram_inputs
  set_input_delay {*}$port_clock -min 100 $ram_inputs
  set_output_delay {*}$port_clock -max 150 $ram_outputs
  set_output_delay {*}$port_clock -min -50 $ram_outputs
}

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Exceptions
# The straps are tied at integration and never change while the clock runs.
set_false_path -from $strap_inputs

# The SLC data banks return read data two cycles after the address and hold
# it until the next read, so the capture is two edges after the launch.
# In ehn_slice the RAM wrapper registers that data, so the path is one cycle.
if {[llength $ram_inputs] > 0} {
  set_multicycle_path 2 -setup -from [get_ports i_slcd_rdata*]
  set_multicycle_path 1 -hold -from [get_ports i_slcd_rdata*]
}
