rtl/spb_pkg.sv
rtl/spb_ram.sv
rtl/spb_rst_sync.sv
rtl/spb_regs.sv
rtl/spb_prof_etab.sv
rtl/spb_prof_scan.sv
rtl/spb_prof_validate.sv
rtl/spb_profile_mgr.sv
rtl/spb_inline.sv
