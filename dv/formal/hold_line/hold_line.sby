[options]
mode prove
depth 36
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top ptg_hold_line_formal ptg_pkg.sv ptg_beat_if.sv ptg_hold_line.sv ptg_formal_reset.sv ptg_hold_line_formal.sv
prep -top ptg_hold_line_formal

[files]
rtl/ptg_pkg.sv
rtl/if/ptg_beat_if.sv
rtl/ptg_hold_line.sv
dv/formal/ptg_formal_reset.sv
dv/formal/hold_line/ptg_hold_line_formal.sv
