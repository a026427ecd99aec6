arn_probe_pkg.sv
arn_fifo_checker.sv
arn_async_fifo_checker.sv
arn_common_bind.sv
