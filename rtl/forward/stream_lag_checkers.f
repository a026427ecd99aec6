arn_stream_lag_checker.sv
arn_stream_lag_bind.sv
