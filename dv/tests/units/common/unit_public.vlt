`verilator_config
// Simulation builds of the unit benches (dv/tests/units/common/unit_runner.py): the signals that
// cocotb reaches through VPI, in place of cocotb's --public-flat-rw. The benches drive the
// inputs of their wrapper amp_<unit>_tb and sample its outputs and nets. Only the inputs
// (*_i, *_ni and the AXI manager port m_axi_*) are writable: a writable signal counts as an
// input to the simulator's scheduler, so the logic that reads it is evaluated again on every
// input change, and no signal of the design below the wrapper is kept visible.
public_flat_rd -module "amp_*_tb" -var "*"
public_flat_rw -module "amp_*_tb" -var "*_i"
public_flat_rw -module "amp_*_tb" -var "*_ni"
public_flat_rw -module "amp_*_tb" -var "m_axi_*"
