arn_pkg.sv
