# Amphora-CDE timing constraints (ASAP7; time unit ps).
# core_clk_i: core and AXI4 manager, 500 MHz. reg_clk_i: AXI4-Lite, 200 MHz, asynchronous.
set core_period 2000
set reg_period  5000
set core_io [expr {0.4 * $core_period}]
set reg_io  [expr {0.4 * $reg_period}]

# Boundary of the block (every port but the clocks). Each figure models a flop on the other side.
# Latest arrival of an input and latest required time of an output: 40 % of the period, the
# budget the other side's logic and wire get.
# Earliest arrival of an input: 0, a flop on the other side clocked by the same edge, with no
# logic or wire delay after it, so that a short input path is checked for hold.
set in_min 0
# Earliest required time of an output: minus the hold time of the receiving flop (ASAP7
# DFFHQNx1 D pin, 10 to 20 ps at the slow and fast corners for fast data edges, rounded up).
set out_min -25
# Inputs are driven by the platform's buffer (its MIN_BUF_CELL_AND_PORTS and HOLD_BUF_CELL).
set drive_cell BUFx2_ASAP7_75t_R
set drive_pin  Y
# Slew at that buffer's input: a flop output on a short wire, about 40 ps in the ASAP7 library.
set drive_in_slew 40
# Load of each output: a receiving flop's D pin (about 0.6 fF) and its wire, taken as the
# platform's ABC_LOAD_IN_FF (3.898 fF, four buffer inputs), rounded up; in fF.
set out_load 4.0

# Delays, driving cell and load on a list of input or output ports of one clock.
proc amp_in_delays { clk max ports } {
  set_input_delay -max $max -clock $clk $ports
  set_input_delay -min $::in_min -clock $clk $ports
  set_driving_cell -lib_cell $::drive_cell -pin $::drive_pin \
    -input_transition_rise $::drive_in_slew -input_transition_fall $::drive_in_slew $ports
}
proc amp_out_delays { clk max ports } {
  set_output_delay -max $max -clock $clk $ports
  set_output_delay -min $::out_min -clock $clk $ports
  set_load $::out_load $ports
}

# Unit-by-unit runs (syn/config.mk, AMP_UNIT) time a core_clk unit through its flat-port top
# syn/amp_syn_<unit>.sv: one clock on clk_i, the same I/O budget on every other port. The
# register unit's top (amp_syn_csr) has both clocks, core_clk_i and reg_clk_i, and gets the
# clocks and crossing exceptions of the whole design; its AXI4-Lite ports and reg_rst_ni are
# in reg_clk, every other port in core_clk.
if {[llength [get_ports -quiet core_clk_i]] == 0} {
  create_clock -name core_clk -period $core_period [get_ports clk_i]
  amp_in_delays core_clk $core_io [all_inputs -no_clocks]
  amp_out_delays core_clk $core_io [all_outputs]
} else {
  create_clock -name core_clk -period $core_period [get_ports core_clk_i]
  create_clock -name reg_clk  -period $reg_period  [get_ports reg_clk_i]

  # The clocks have no phase relation. -allow_paths keeps the crossings timed, so that the
  # max-delay exceptions below apply to them. A crossing they do not name is timed as if the
  # clocks were related: with periods of 2,000 and 5,000 ps the closest edges are 1,000 ps
  # apart either way (a reg_clk edge at 5,000 to the core_clk edge at 6,000, a core_clk edge at
  # 4,000 to the reg_clk edge at 5,000), so a direct flop-to-flop crossing of less than about
  # 1,000 ps passes. Timing does not find a crossing outside the common cells.
  set_clock_groups -asynchronous -allow_paths -group {core_clk} -group {reg_clk}

  # Hold between asynchronous clocks has no meaning: any arrival can meet any edge, which the
  # synchronizers and the bundled-data protocol cover. Hold inside each domain stays timed.
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks reg_clk]
  set_false_path -hold -from [get_clocks reg_clk] -to [get_clocks core_clk]

  # Clock-domain crossings. The domains meet only in amp_cdc_handshake (register access) and in
  # amp_csr_rst_hs (reset handshake of its two halves), through amp_cdc_sync. Each exception is
  # a data-path-only maximum delay (clock latency ignored).
  #
  # 1. Synchronizer first stages (sync_q[0] of amp_cdc_sync; only the first stage has an input
  #    from the other clock): at most one destination period. The toggle or level then settles
  #    within the cycle it is captured in, so the second stage only resolves metastability, and
  #    the latency of a crossing is known to within one destination cycle, which the
  #    bundled-data rule below relies on.
  proc amp_cells { patterns } {
    set cells [get_cells -hierarchical $patterns]
    if { [llength $cells] == 0 } {
      error "amp_top.sdc: no cell matches $patterns"
    }
    return $cells
  }
  set sync_core [amp_cells {*u_sync_req*sync_q* *u_rst_hs_core*sync_q*}]
  set sync_reg  [amp_cells {*u_sync_ack*sync_q* *u_rst_hs_reg*sync_q*}]
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks reg_clk] -to $sync_core
  set_max_delay -ignore_clock_latency $reg_period -from [get_clocks core_clk] -to $sync_reg
  #
  # 2. Bundled data of amp_cdc_handshake: the request data register (reg_clk) and the response
  #    data register (core_clk) change only with their toggle and then hold until the toggle
  #    is acknowledged. The receiving side uses them no earlier than three of its edges after
  #    it captured the toggle (synchronizer, toggle detect, pending flag). At most one
  #    destination period of data path, like the toggle's own, keeps every data bit settled
  #    before its use. The registers are named by clock and instance (u_cdc), as synthesis may
  #    rename a register after the net it drives.
  proc amp_regs_in { clk pattern } {
    set cells {}
    foreach c [all_registers -clock $clk -cells] {
      if { [string match $pattern [get_full_name $c]] } {
        lappend cells $c
      }
    }
    if { [llength $cells] == 0 } {
      error "amp_top.sdc: no $clk register matches $pattern"
    }
    return $cells
  }
  set hs_reg  [amp_regs_in reg_clk {*u_cdc[./]*}]
  set hs_core [amp_regs_in core_clk {*u_cdc[./]*}]
  set_max_delay -ignore_clock_latency $core_period -from $hs_reg -to [get_clocks core_clk]
  set_max_delay -ignore_clock_latency $reg_period -from $hs_core -to [get_clocks reg_clk]

  # Port lists per clock, for the delays, driving cell and load of the boundary (top of file).
  if {[llength [get_ports -quiet m_axi_awvalid]] == 0} {
    # Register unit run: the AXI4-Lite ports in reg_clk, every other port in core_clk.
    set reg_in {}
    set core_in {}
    foreach p [all_inputs -no_clocks] {
      set n [get_name $p]
      if {[string match s_axil_* $n]} {
        lappend reg_in $p
      } elseif {$n ne "core_rst_ni" && $n ne "reg_rst_ni"} {
        lappend core_in $p
      }
    }
    set reg_out {}
    set core_out {}
    foreach p [all_outputs] {
      if {[string match s_axil_* [get_name $p]]} {
        lappend reg_out $p
      } else {
        lappend core_out $p
      }
    }
  } else {
    set core_in  [get_ports {m_axi_awready m_axi_wready m_axi_arready m_axi_bid m_axi_bresp
      m_axi_bvalid m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid test_en_i}]
    set core_out [get_ports {m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize m_axi_awburst
      m_axi_awlock m_axi_awcache m_axi_awprot m_axi_awqos m_axi_awvalid m_axi_wdata
      m_axi_wstrb m_axi_wlast m_axi_wvalid m_axi_bready m_axi_arid m_axi_araddr m_axi_arlen
      m_axi_arsize m_axi_arburst m_axi_arlock m_axi_arcache m_axi_arprot m_axi_arqos
      m_axi_arvalid m_axi_rready irq_o}]
    set reg_in   [get_ports {s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_wdata
      s_axil_wstrb s_axil_wvalid s_axil_bready s_axil_araddr s_axil_arprot s_axil_arvalid
      s_axil_rready}]
    set reg_out  [get_ports {s_axil_awready s_axil_wready s_axil_bresp s_axil_bvalid
      s_axil_arready s_axil_rdata s_axil_rresp s_axil_rvalid}]
  }
  amp_in_delays core_clk $core_io $core_in
  amp_out_delays core_clk $core_io $core_out
  amp_in_delays reg_clk $reg_io $reg_in
  amp_out_delays reg_clk $reg_io $reg_out

  # Reset inputs are asserted asynchronously and released through amp_cdc_rst_sync (in the
  # register unit's run they feed its boundary registers); they get the same boundary as the
  # data inputs of their clock.
  amp_in_delays core_clk $core_io [get_ports core_rst_ni]
  amp_in_delays reg_clk $reg_io [get_ports reg_rst_ni]
}
