# The row changes a constant of the schedule check, and the rest of imb_mod.sv
# must be unchanged, so only the constants are compared.
[gold]
exec -expect-return 0 -- @ROOT@/dv/mutants/eqy/mod_consts_extract @ROOT@/rtl/ctrl/imb_mod.sv @MUTANT@/eqy_gold
read_slang -D SYNTHESIS +incdir+@ROOT@/rtl/pkg +incdir+@MUTANT@/eqy_gold @ROOT@/rtl/pkg/imb_pkg.sv @ROOT@/rtl/pkg/imb_reg_pkg.sv @ROOT@/rtl/pkg/imb_sched_pkg.sv @MUTANT@/eqy_gold/mod_consts.sv --top mod_consts
prep -top mod_consts

[gate]
exec -expect-return 0 -- @ROOT@/dv/mutants/eqy/mod_consts_extract @MUTANT@/rtl/ctrl/imb_mod.sv @MUTANT@/eqy_gate
exec -expect-return 0 -- @ROOT@/dv/mutants/eqy/mod_consts_extract @ROOT@/rtl/ctrl/imb_mod.sv @MUTANT@/eqy_gate/gold
exec -expect-return 0 -- cmp @MUTANT@/eqy_gate/gold/rest.sv @MUTANT@/eqy_gate/rest.sv
read_slang -D SYNTHESIS +incdir+@ROOT@/rtl/pkg +incdir+@MUTANT@/eqy_gate @ROOT@/rtl/pkg/imb_pkg.sv @ROOT@/rtl/pkg/imb_reg_pkg.sv @ROOT@/rtl/pkg/imb_sched_pkg.sv @MUTANT@/eqy_gate/mod_consts.sv --top mod_consts
prep -top mod_consts

[strategy sby]
use sby
depth 1
engine smtbmc yices

# one partition, because eqy would otherwise prove every bit of every constant alone
[partition *]
merge *
