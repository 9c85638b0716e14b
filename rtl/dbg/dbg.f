rtl/dbg/amp_dbg_regs.sv
rtl/dbg/amp_dbg_rdlat.sv
rtl/dbg/amp_dbg_evt.sv
rtl/dbg/amp_dbg_perf.sv
rtl/dbg/amp_dbg_tevt.sv
rtl/dbg/amp_dbg_trace.sv
rtl/dbg/amp_dbg_jtrace.sv
rtl/dbg/amp_dbg_halt.sv
rtl/dbg/amp_dbg.sv
