`verilator_config
// Lint waivers of the flat-port unit tops syn/amp_syn_<unit>.sv (syn/lint_tops.sh; make lint's
// runs elaborate amp_top only).
// A unit top connects an interface instance to its one unit only: signals of a shared or
// observed port that the unit neither drives nor reads (the encoder's half of the table
// builder port at the token buffer, the halt request at an observer) stay unconnected.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/amp_*_if.sv" -match "*not driven, nor used*"
// A unit top compiles the whole design's file list, so the packages of other units are in it;
// each unit uses only some of their constants.
lint_off -rule UNUSEDPARAM -file "*rtl/*/amp_*_pkg.sv"
