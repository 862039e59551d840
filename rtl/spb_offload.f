rtl/spb_pkg.sv
rtl/spb_ram.sv
rtl/spb_rst_sync.sv
rtl/spb_offload.sv
