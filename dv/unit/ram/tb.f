--timescale 1ns/1ps
rtl/common/arn_ram_1rw.sv
dv/unit/ram/tb_ram_lane.sv
dv/unit/ram/tb_ram.sv
