dv/cover/ptg_verdict_cover.sv
dv/cover/ptg_ingress_cover.sv
dv/cover/ptg_egress_cover.sv
dv/cover/ptg_commit_cover.sv
dv/cover/ptg_state_cover.sv
dv/cover/ptg_pass_cover.sv
dv/cover/ptg_walk_cover.sv
dv/cover/ptg_control_cover.sv
dv/cover/ptg_extract_cover.sv
