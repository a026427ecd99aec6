--timescale 1ns/1ps
+define+ARN_ASAP7
-F rtl/common/asap7/asap7.f
rtl/common/arn_ram_1rw.sv
rtl/common/arn_ram_1r1w.sv
rtl/common/arn_flop_array.sv
rtl/common/arn_ram_2clk.sv
+incdir+dv/unit/ram
dv/unit/ram/tb_ram_lane.sv
dv/unit/ram/tb_ram_1r1w_lane.sv
dv/unit/ram/tb_ram_2clk_lane.sv
dv/unit/ram/tb_ram.sv
