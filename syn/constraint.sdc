# Timing constraints for wtn_top and for each of its units alone, 320 MHz
# core clock (ASAP7 units are ps)

# The flow reads the period for its gate mapping from the text of this file,
# not by running it, so the clock is created with a literal period
create_clock -name core_clock -period 3125 [get_ports clk]
set clock_port [get_ports clk]
set clock_period [get_property [get_clocks core_clock] period]

# Boundary budgets
#
# Every net between two units is split at the driver's pin. The driver must
# have it there by its class's deadline, and the receiver takes it as arriving
# a margin later, which covers the wire and any glue of wtn_top on the way.
# So a driver's maximum output delay and a receiver's maximum input delay add
# up to the period plus the margin. Deadline and margin are fractions of the
# period.
set budget_classes {
  data     {0.35 0.10}
  status   {0.12 0.03}
  request  {0.25 0.05}
  grant    {0.55 0.10}
  glue     {0.25 0.05}
  reset    {0.10 0.00}
  external {0.30 0.00}
  ready    {0.55 0.00}
}

# Ports not named here are data. The request, grant and ready classes carry
# the slot handshake, which passes through wtn_sched in the same cycle, and
# wtn_csr turns init_done into its request. The agents' data reaches the
# grant-class mq_data of wtn_slot_pipe through the issue mux, which the later
# class only makes safer. credit_ok comes from a flop of wtn_top. An
# integrator drives rst_n from its reset synchronizer and s_search_valid from
# its own flops. Several handshake outputs, wtn_csr's request among them, are
# gated by rst_n in the same cycle, so the reset class leaves them most of
# their own budget.
set port_classes {
  init_done      status
  sweeping       status
  ecc_mq_valid   request
  ecc_mq_last    request
  csr_mq_valid   request
  csr_mq_last    request
  ins_mq_valid   request
  ins_mq_last    request
  del_mq_valid   request
  del_mq_last    request
  mq_valid       request
  mq_last        request
  mq_ready       grant
  ecc_mq_ready   grant
  csr_mq_ready   grant
  ins_mq_ready   grant
  del_mq_ready   grant
  issue_search   grant
  issue_maint    grant
  issue_agent    grant
  mq_data        grant
  cnt_search     grant
  cnt_maint_cmd  grant
  credit_ok      glue
  rst_n          reset
  s_search_valid external
  s_search_ready ready
  s_cmd_tready   ready
  s_axil_awready ready
  s_axil_wready  ready
  s_axil_arready ready
  s_axil_bvalid  ready
  s_axil_rvalid  ready
  m_result_valid ready
}

# Hold. Every output must keep its old value until io_hold after the edge,
# and every input is taken to keep it that long. A flop of this library has
# at least 32 ps from clock to output at the fast corner.
set io_hold 25

proc wtn_port_budget {port} {
  global budget_classes port_classes
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  set class data
  if {[dict exists $port_classes $name]} {
    set class [dict get $port_classes $name]
  }
  return [dict get $budget_classes $class]
}

# Clock pin of the flop or macro that owns a data pin, if any
proc wtn_clock_pin {pin} {
  if {[catch {get_cells -of_objects $pin} cell] || $cell eq {}} {
    return {}
  }
  foreach candidate [get_pins -of_objects $cell] {
    if {[string match -nocase */clk [get_full_name $candidate]]} {
      return $candidate
    }
  }
  return {}
}

# Port delays
#
# In the chip a neighbour's flops sit on the same balanced tree as ours, so
# each port's delays are taken from the clock pin of the first flop or macro
# behind it (-reference_pin), not from the ideal edge. From the ideal edge
# every input missed hold by the tree latency at the macros once the tree was
# built. A virtual clock's latency would be one figure for both corners.
# Before the tree is built the reference pins see the ideal clock, and a port
# with no flop or macro behind it keeps the ideal edge. The reset is
# synchronous, so rst_n is timed like any data input.
foreach port [get_ports * -filter "direction == input"] {
  if {$port eq $clock_port} {
    continue
  }
  lassign [wtn_port_budget $port] deadline margin
  set reference {}
  foreach endpoint [get_fanout -from $port -endpoints_only -flat] {
    set reference [wtn_clock_pin $endpoint]
    if {$reference ne {}} {
      break
    }
  }
  set options [list -clock core_clock]
  if {$reference ne {}} {
    lappend options -reference_pin $reference
  }
  set_input_delay -max [expr {($deadline + $margin) * $clock_period}] {*}$options $port
  set_input_delay -min $io_hold {*}$options $port
}

foreach port [all_outputs] {
  lassign [wtn_port_budget $port] deadline margin
  set reference {}
  foreach startpoint [get_fanin -to $port -startpoints_only -flat] {
    set reference [wtn_clock_pin $startpoint]
    if {$reference ne {}} {
      break
    }
  }
  set options [list -clock core_clock]
  if {$reference ne {}} {
    lappend options -reference_pin $reference
  }
  set_output_delay -max [expr {(1.0 - $deadline) * $clock_period}] {*}$options $port
  set_output_delay -min [expr {-$io_hold}] {*}$options $port
}
