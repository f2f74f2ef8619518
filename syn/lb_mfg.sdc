# Timing constraints of lb_mfg, clk at 600 MHz and tck at 25 MHz on ASAP7 (times in ps, loads in fF)
current_design lb_mfg

set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

set tck_period 40000
create_clock -name tck -period $tck_period [get_ports tck]

# Pattern datapath clock
# lb_clk_gate maps to a low-transparent latch and an AND cell. We let clk
# propagate through the AND, so the gated flops are timed against clk and STA
# infers a gating check on the AND (a generated clock on its output would drop
# that check). The latch and AND are separate cells that can see different
# clock skew, so the check gets margins. The hold margin stays below the
# latch's clock-to-output until hold fixing can pad the enable.
set_clock_gating_check -setup 50 -hold 10

# Port budgets
# Every synchronous neighbour is a flop of the clk domain, the CUT included
# (cut_rsp.half_phase is a clk-synchronous level like the scan outputs). It
# gets 30% of the period on each port. The minimum delays are zero, which is
# the worst case for our own hold checks.
set io_max [expr {0.30 * $clk_period}]
set io_min 0

set jtag_inputs [get_ports {tms tdi trst_n}]
set jtag_outputs [get_ports {tdo tdo_en}]

proc ports_except { ports excluded } {
  set names [lmap port $excluded { get_full_name $port }]
  set kept {}
  foreach port $ports {
    if { [get_full_name $port] ni $names } {
      lappend kept $port
    }
  }
  return $kept
}

set clk_inputs [ports_except [all_inputs -no_clocks] $jtag_inputs]
set clk_outputs [ports_except [all_outputs] $jtag_outputs]

set_input_delay -clock clk -max $io_max $clk_inputs
set_input_delay -clock clk -min $io_min $clk_inputs
set_output_delay -clock clk -max $io_max $clk_outputs
set_output_delay -clock clk -min $io_min $clk_outputs

# The CUT clock enables (cut_req.clk_en_core and clk_en_half) feed latch-based
# gates at the root of the CUT clock tree, which see the edge ahead of the
# leaf flops. They get 40% of the period to cover that insertion delay. Their
# port bits are counted from cut_req_t in lb_pkg, so that a change of the
# struct moves them here too, and a field we cannot find stops the flow.
proc cut_req_bit { field } {
  set package [lsearch -inline -glob $::env(VERILOG_FILES) */rtl/lb_pkg.sv]
  if { $package eq "" } {
    error "lb_pkg.sv is not among VERILOG_FILES"
  }
  set channel [open $package r]
  set text [read $channel]
  close $channel
  if {
    ![regexp {NUM_CHAINS = ([0-9]+);} $text -> num_chains]
    || ![regexp {typedef struct packed \{([^\}]*)\} cut_req_t;} $text -> body]
  } {
    error "cut_req_t or NUM_CHAINS not found in $package"
  }
  set widths {}
  foreach line [split [string trim $body] "\n"] {
    if { [regexp {^\s*logic\s+(\S+);$} $line -> name] } {
      lappend widths [list $name 1]
    } elseif { [regexp {^\s*logic\s+\[NUM_CHAINS-1:0\]\s+(\S+);$} $line -> name] } {
      lappend widths [list $name $num_chains]
    } else {
      error "unparsed cut_req_t field: $line"
    }
  }
  set bit 0
  foreach field_width [lreverse $widths] {
    lassign $field_width name width
    if { $name eq $field } {
      if { $width != 1 } {
        error "cut_req_t.$field is not one bit"
      }
      return $bit
    }
    incr bit $width
  }
  error "cut_req_t has no field $field"
}

set clock_enables [get_ports [list "cut_req\[[cut_req_bit clk_en_core]\]" \
  "cut_req\[[cut_req_bit clk_en_half]\]"]]
if { [llength $clock_enables] != 2 } {
  error "clock enable ports not found"
}
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] $clock_enables

# JTAG ports
# The tester drives tms and tdi on the falling edge of tck and samples tdo on
# the rising edge (IEEE 1149.1), and our tdo flops launch on the falling edge.
# The inputs are therefore timed from the falling edge: at most a tenth of the
# period of tester skew, at least zero, which leaves the rising-edge TAP flops
# 0.4 of a period of setup and half a period of hold. The output minimum
# delay is zero, as on the clk ports.
set_input_delay -clock tck -clock_fall -max [expr {0.10 * $tck_period}] $jtag_inputs
set_input_delay -clock tck -clock_fall -min 0 $jtag_inputs
set_output_delay -clock tck -max [expr {0.30 * $tck_period}] $jtag_outputs
set_output_delay -clock tck -min 0 $jtag_outputs

# trst_n is released asynchronously while tms is high. In Test-Logic-Reset with
# tms high every TAP and bridge flop on tck loads its reset value, except the
# first stages of the lb_sync synchronizers, which resolve like any other
# sample, so a release near either tck edge is harmless and is not timed.
set_false_path -from [get_ports trst_n]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]

# Reset
# rst_n is asynchronous and only reaches the asynchronous pins of lb_rst_sync,
# which releases it in step with clk, so paths from the port are cut. The
# output flop of lb_rst_sync drives the asynchronous pins of every clk flop and
# two data loads (pready and the APB transfer qualifier). Up to placement that
# net has about 3,000 loads on one driver, so we cut every path through the
# flop's output there. reset_timing.tcl drops this false path before clock tree
# synthesis, and recovery, removal and the two data loads are timed from then
# on. It names a pin, so that write_sdc cannot merge it with the false paths
# from ports.
set_false_path -from [get_ports rst_n]

set reset_out [get_pins -of_objects [get_cells u_core.u_rst_sync.rst_out_n* \
  -filter "ref_name =~ DFF*"] -filter "direction == output"]
if { [llength $reset_out] != 1 } {
  error "reset synchronizer output not found"
}
set_false_path -through $reset_out

# PMU handshake
# pmu_gnt and pmu_abort are asynchronous, and each goes straight into the first
# flop of its own lb_sync. The abort bound allows one clk edge of missed setup
# at that flop, so we bound the pin-to-flop path to one period instead of
# cutting it. The input delay is zero because the PMU has no clock relation to
# clk. Hold is cut because a late sample is already in the bound.
set pmu_inputs [get_ports {pmu_gnt pmu_abort}]
set_input_delay -clock clk -max 0 $pmu_inputs
set_input_delay -clock clk -min 0 $pmu_inputs
set_max_delay $clk_period -from $pmu_inputs
set_false_path -hold -from $pmu_inputs

# TAP crossings
# tck comes from the tester and has no phase relation to clk, so the two
# clocks are asynchronous. The paths between them are the REGACC handshake
# (request, payload, acknowledge and response), the clk reset report and its
# echo, and the STATUS bits, each into an lb_sync flop or into a register that
# is loaded only after the synchronized handshake says that its source is
# stable. We bound every one of them to one clk period without clock latency
# instead of cutting them, which keeps the source stable for the two
# synchronizer stages before its copy is taken. Hold has no meaning between
# unrelated edges and is cut.
set_clock_groups -asynchronous -allow_paths -group [get_clocks clk] -group [get_clocks tck]
set_max_delay -ignore_clock_latency $clk_period -from [get_clocks tck] -to [get_clocks clk]
set_max_delay -ignore_clock_latency $clk_period -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
