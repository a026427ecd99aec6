arn_sync.sv
arn_reset_sync.sv
arn_fifo.sv
arn_flop_array.sv
arn_ram_2clk.sv
arn_async_fifo.sv
arn_ram_1rw.sv
arn_ram_1r1w.sv
