arn_mac_rx_checker.sv
arn_mac_rx_core_checker.sv
arn_mac_tx_core_checker.sv
arn_mac_tx_checker.sv
arn_mac_tx_line_checker.sv
arn_mac_tx_stop_checker.sv
arn_port_mac_checker.sv
arn_mm_tx_checker.sv
arn_mac_bind.sv
arn_mm_rx_checker.sv
arn_mm_rx_bind.sv
