[tasks]
bmc
cover
cover_two

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 20
cover_two: mode cover
cover_two: depth 48
cover_two: skip 44

[engines]
bmc: abc bmc3
cover: btor btormc
cover_two: btor btormc

[script]
bmc: read_slang arn_pkg.sv arn_sync.sv arn_crc32_64.sv arn_mm_tx_queue.sv arn_mac_tx_line.sv arn_mac_tx.sv tb_mm_tx_formal.sv --top tb_mm_tx_formal
cover: read_slang -D ARN_FORMAL_COVER arn_pkg.sv arn_sync.sv arn_crc32_64.sv arn_mm_tx_queue.sv arn_mac_tx_line.sv arn_mac_tx.sv tb_mm_tx_formal.sv --top tb_mm_tx_formal
cover_two: read_slang -D ARN_FORMAL_COVER_TWO arn_pkg.sv arn_sync.sv arn_crc32_64.sv arn_mm_tx_queue.sv arn_mac_tx_line.sv arn_mac_tx.sv tb_mm_tx_formal.sv --top tb_mm_tx_formal
prep -top tb_mm_tx_formal
async2sync
bmc: flatten
bmc: memory_map
bmc: opt -full
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq

[files]
../../../../rtl/pkg/arn_pkg.sv
../../../../rtl/common/arn_sync.sv
arn_crc32_64.sv
../../../../rtl/mac/arn_mm_tx_queue.sv
../../../../rtl/mac/arn_mac_tx_line.sv
../../../../rtl/mac/arn_mac_tx.sv
tb_mm_tx_formal.sv
