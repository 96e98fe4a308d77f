# Bounded: the contents of the 64-entry fifo outlive any induction depth, and pdr did not close
# within eight minutes on all the checks, nor within three on the control checks alone. The
# first beats can arrive from cycle 6 on.
[tasks]
control
order

[options]
mode bmc
control: depth 40
order: depth 18
timeout 1800

[engines]
abc bmc3

[script]
control: read_slang -D SYNTHESIS -G ORDER_CHECKS=0 --top ptg_egress_formal ptg_pkg.sv ptg_beat_if.sv ptg_verdict_if.sv ptg_credit_if.sv ptg_cancel_if.sv ptg_drain_if.sv ptg_fifo.sv ptg_egress.sv ptg_formal_reset.sv ptg_egress_formal.sv
order: read_slang -D SYNTHESIS -G ORDER_CHECKS=1 --top ptg_egress_formal ptg_pkg.sv ptg_beat_if.sv ptg_verdict_if.sv ptg_credit_if.sv ptg_cancel_if.sv ptg_drain_if.sv ptg_fifo.sv ptg_egress.sv ptg_formal_reset.sv ptg_egress_formal.sv
prep -top ptg_egress_formal

[files]
rtl/ptg_pkg.sv
rtl/if/ptg_beat_if.sv
rtl/if/ptg_verdict_if.sv
rtl/if/ptg_credit_if.sv
rtl/if/ptg_cancel_if.sv
rtl/if/ptg_drain_if.sv
rtl/ptg_fifo.sv
rtl/ptg_egress.sv
dv/formal/ptg_formal_reset.sv
dv/formal/egress/ptg_egress_formal.sv
