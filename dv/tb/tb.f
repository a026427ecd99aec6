dv/tb/arn_tb_if.sv
dv/model/arn_ref_frame_pkg.sv
dv/model/arn_ref_model_pkg.sv
dv/model/arn_ref_stream_pkg.sv
dv/model/arn_ref_latency_pkg.sv
dv/model/arn_ref_meter_window_pkg.sv
dv/model/arn_ref_gate_pkg.sv
dv/model/arn_ref_gate_shaper_pkg.sv
dv/model/arn_ref_preempt_pkg.sv
dv/tb/arn_tb_bfm_pkg.sv
dv/tb/arn_tb_env_pkg.sv
dv/tb/arn_tb_tests_pkg.sv
dv/tb/arn_tb_stream_tests_pkg.sv
dv/tb/arn_tb_gate_tests_pkg.sv
dv/tb/arn_tb_preempt_tests_pkg.sv
dv/tb/arn_tb_isolation_pkg.sv
dv/tb/arn_tb_top.sv
