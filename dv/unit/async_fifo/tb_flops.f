--timescale 1ps/1ps
-F rtl/common/common.f
-F rtl/common/common_checkers.f
dv/unit/async_fifo/tb_async_fifo_lane.sv
dv/unit/async_fifo/tb_fifo_lane.sv
dv/unit/async_fifo/tb_async_fifo.sv
