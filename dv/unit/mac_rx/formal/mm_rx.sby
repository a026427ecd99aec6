[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
read_slang arn_pkg.sv arn_mm_rx_pkg.sv arn_crc32_64.sv arn_mm_rx_reasm.sv tb_mm_rx_formal.sv --top tb_mm_rx_formal
prep -top tb_mm_rx_formal
async2sync

[files]
../../../../rtl/pkg/arn_pkg.sv
../../../../rtl/mac/arn_mm_rx_pkg.sv
../../mac_tx/formal/arn_crc32_64.sv
../../../../rtl/mac/arn_mm_rx_reasm.sv
tb_mm_rx_formal.sv
