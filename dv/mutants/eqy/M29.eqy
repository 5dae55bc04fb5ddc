[gold]
read_slang -D SYNTHESIS +incdir+@ROOT@/rtl/pkg @ROOT@/rtl/pkg/imb_pkg.sv @ROOT@/rtl/pkg/imb_reg_pkg.sv @ROOT@/rtl/regs/imb_regs_cfg.sv --top imb_regs_cfg
prep -top imb_regs_cfg

[gate]
read_slang -D SYNTHESIS +incdir+@ROOT@/rtl/pkg @ROOT@/rtl/pkg/imb_pkg.sv @ROOT@/rtl/pkg/imb_reg_pkg.sv @MUTANT@/rtl/regs/imb_regs_cfg.sv --top imb_regs_cfg
prep -top imb_regs_cfg

[strategy sby]
use sby
depth 4
engine smtbmc yices
