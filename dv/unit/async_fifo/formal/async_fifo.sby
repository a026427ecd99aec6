[tasks]
prove_pdr
prove_depth_2
cover

[options]
prove_pdr: mode prove
prove_depth_2: mode prove
cover: mode cover
cover: depth 80
multiclock on

[engines]
prove_pdr: abc pdr
prove_depth_2: abc pdr
cover: smtbmc yices

[script]
prove_pdr: read_slang arn_flop_array.sv arn_ram_2clk.sv arn_async_fifo.sv arn_sync.sv tb_async_fifo_formal.sv --top tb_async_fifo_formal
cover: read_slang arn_flop_array.sv arn_ram_2clk.sv arn_async_fifo.sv arn_sync.sv tb_async_fifo_formal.sv --top tb_async_fifo_formal
prove_depth_2: read_slang -D ARN_FORMAL_DEPTH_2 arn_flop_array.sv arn_ram_2clk.sv arn_async_fifo.sv arn_sync.sv tb_async_fifo_formal.sv --top tb_async_fifo_formal
prep -top tb_async_fifo_formal

[files]
../../../../rtl/common/arn_flop_array.sv
../../../../rtl/common/arn_ram_2clk.sv
../../../../rtl/common/arn_async_fifo.sv
arn_sync.sv
tb_async_fifo_formal.sv
