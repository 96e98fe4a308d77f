rtl/ptg_pkg.sv
rtl/if/ptg_cancel_order_if.sv
rtl/if/ptg_cancel_layout_if.sv
rtl/if/ptg_cancel_if.sv
rtl/if/ptg_cancel_record_if.sv
rtl/ptg_fifo.sv
rtl/ptg_cancel_builder.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_fifo_chk.sv
rtl/chk/ptg_cancel_builder_chk.sv
dv/unit/cancel_builder/tb_ptg_cancel_builder.sv
