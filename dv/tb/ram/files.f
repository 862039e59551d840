rtl/spb_ram.sv
rtl/spb_ram_1r1w.sv
dv/tb/ram/tb_ram_port.sv
dv/tb/ram/tb_ram.sv
