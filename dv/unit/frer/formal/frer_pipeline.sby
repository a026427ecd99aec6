[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DARN_NUM_RECOVERY=2 -DARN_NUM_STREAMS=2 arn_pkg.sv arn_frer_pkg.sv arn_ram_1r1w.sv arn_frer_decide.sv arn_frer_regs.sv arn_frer.sv tb_frer_pipeline_formal.sv --top tb_frer_pipeline_formal
prep -top tb_frer_pipeline_formal

[files]
../../../../rtl/pkg/arn_pkg.sv
../../../../rtl/frer/arn_frer_pkg.sv
../../../../rtl/common/arn_ram_1r1w.sv
../../../../rtl/frer/arn_frer_decide.sv
../../../../rtl/frer/arn_frer_regs.sv
../../../../rtl/frer/arn_frer.sv
tb_frer_pipeline_formal.sv
