--timescale 1ns/1ps
rtl/pkg/arn_pkg.sv
-F rtl/common/common.f
-F rtl/common/common_checkers.f
-F rtl/time/time.f
-F rtl/time/time_checkers.f
dv/unit/time/tb_time.sv
