// =============================================================================
// asb_sched.f : sources of asb_sched for layout
// =============================================================================

rtl/asb_pkg.sv
rtl/asb_sched_prog.sv
rtl/asb_sched.sv
