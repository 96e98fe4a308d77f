dv/tb/tb.vlt
dv/model/ptg_book_model_pkg.sv
dv/model/ptg_throttle_model_pkg.sv
dv/model/ptg_model_pkg.sv
dv/model/ptg_cancel_model_pkg.sv
dv/tb/ptg_tb_pkg.sv
dv/tb/ptg_exchange_pkg.sv
dv/tb/ptg_tb_if.sv
dv/tb/ptg_test_pkg.sv
dv/tb/ptg_state_test_pkg.sv
dv/tb/ptg_throttle_test_pkg.sv
dv/tb/ptg_mix_test_pkg.sv
dv/tb/ptg_cancel_test_pkg.sv
dv/tb/ptg_port_test_pkg.sv
dv/tb/ptg_reset_test_pkg.sv
dv/tb/ptg_stream_driver.sv
dv/tb/ptg_stream_sink.sv
dv/tb/ptg_stream_monitor.sv
dv/tb/ptg_ref_driver.sv
dv/tb/ptg_ref_monitor.sv
dv/tb/ptg_axil_host.sv
dv/tb/ptg_free_list_fault.sv
dv/tb/tb_ptg_gate.sv
