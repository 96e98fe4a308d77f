# Bounded: pdr did not close within fifteen minutes, and the SRAM ring contents outlive any
# induction depth. Depth 40 covers the init sweep and 22 cycles of traffic.
[options]
mode bmc
depth 40
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -G NUM_ORDERS=8 --top ptg_free_list_formal ptg_pkg.sv ptg_ram_sp.sv ptg_shift_queue.sv ptg_free_list.sv ptg_formal_reset.sv ptg_free_list_formal.sv
prep -top ptg_free_list_formal

[files]
rtl/ptg_pkg.sv
rtl/ptg_ram_sp.sv
rtl/ptg_shift_queue.sv
rtl/ptg_free_list.sv
dv/formal/ptg_formal_reset.sv
dv/formal/free_list/ptg_free_list_formal.sv
