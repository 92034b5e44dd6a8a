[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I . ajg_rst_sync.v ajg_cfg_color.v ajg_cfg_check_free.sv ajg_cfg_status.v ajg_cfg_shift.v ajg_cfg_ovl.v ajg_cfg_base.v ajg_cfg_commit.v ajg_cfg_read.v ajg_cfg.v ajg_cfg_formal.sv --top ajg_cfg_formal
prep -top ajg_cfg_formal

[files]
../rtl/include/ajg_defs.vh
../rtl/include/ajg_regmap.vh
../rtl/ajg_rst_sync.v
../rtl/ajg_cfg_color.v
ajg_cfg_check_free.sv
../rtl/ajg_cfg_status.v
../rtl/ajg_cfg_shift.v
../rtl/ajg_cfg_ovl.v
../rtl/ajg_cfg_base.v
../rtl/ajg_cfg_commit.v
../rtl/ajg_cfg_read.v
../rtl/ajg_cfg.v
ajg_cfg_formal.sv
