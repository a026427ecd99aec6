[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 62
cover: cover_assert on

[engines]
bmc: abc bmc3
cover: smtbmc --nomem --nopresat yices

[script]
bmc: read_slang -D ARN_NUM_PORTS=2 -D ARN_BUFFER_BYTES=512 arn_pkg.sv arn_bm_pkg.sv arn_fifo.sv arn_flop_array.sv arn_ram_1rw.sv arn_bm_free_stack.sv arn_bm_write.sv arn_bm_refcount.sv arn_bm_release.sv arn_bm_reader.sv tb_bm_owner_formal.sv --top tb_bm_owner_formal
cover: read_slang -D ARN_FORMAL_SCENE -D ARN_NUM_PORTS=2 -D ARN_BUFFER_BYTES=512 arn_pkg.sv arn_bm_pkg.sv arn_fifo.sv arn_flop_array.sv arn_ram_1rw.sv arn_bm_free_stack.sv arn_bm_write.sv arn_bm_refcount.sv arn_bm_release.sv arn_bm_reader.sv tb_bm_owner_formal.sv --top tb_bm_owner_formal
prep -top tb_bm_owner_formal
async2sync

[files]
../../../../rtl/pkg/arn_pkg.sv
../../../../rtl/common/arn_fifo.sv
../../../../rtl/common/arn_flop_array.sv
../../../../rtl/common/arn_ram_1rw.sv
../../../../rtl/buffer/arn_bm_pkg.sv
../../../../rtl/buffer/arn_bm_free_stack.sv
../../../../rtl/buffer/arn_bm_write.sv
../../../../rtl/buffer/arn_bm_refcount.sv
../../../../rtl/buffer/arn_bm_release.sv
../../../../rtl/buffer/arn_bm_reader.sv
tb_bm_owner_formal.sv
