[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 17

[engines]
abc bmc3

[script]
read_slang -D ARN_NUM_PORTS=2 -D ARN_BUFFER_BYTES=512 arn_pkg.sv arn_bm_pkg.sv arn_ram_1rw.sv arn_bm_free_stack.sv arn_bm_write.sv tb_bm_alloc_formal.sv --top tb_bm_alloc_formal
prep -top tb_bm_alloc_formal
async2sync

[files]
../../../../rtl/pkg/arn_pkg.sv
../../../../rtl/common/arn_ram_1rw.sv
../../../../rtl/buffer/arn_bm_pkg.sv
../../../../rtl/buffer/arn_bm_free_stack.sv
../../../../rtl/buffer/arn_bm_write.sv
tb_bm_alloc_formal.sv
