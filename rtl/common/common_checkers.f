arn_fifo_checker.sv
arn_async_fifo_checker.sv
arn_common_bind.sv
