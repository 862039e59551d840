rtl/spb_pkg.sv
rtl/spb_core_pkg.sv
rtl/spb_ram.sv
rtl/spb_core_fifo.sv
rtl/spb_msg_mem.sv
dv/tb/msg_mem/tb_msg_mem.sv
dv/checkers/spb_msg_mem_checker.sv
dv/checkers/spb_msg_mem_bind.sv
