# trig_round is the only user of the mutated line, so it is proved alone.
[gold]
exec -- @ROOT@/dv/mutants/eqy/trig_round_extract @ROOT@/rtl/ctrl/imb_sync.sv @MUTANT@/eqy_gold
read_slang -D SYNTHESIS +incdir+@ROOT@/rtl/pkg +incdir+@MUTANT@/eqy_gold @ROOT@/rtl/pkg/imb_pkg.sv @ROOT@/dv/mutants/eqy/trig_round_wrap.sv --top trig_round_wrap
prep -top trig_round_wrap

[gate]
exec -- @ROOT@/dv/mutants/eqy/trig_round_extract @MUTANT@/rtl/ctrl/imb_sync.sv @MUTANT@/eqy_gate
read_slang -D SYNTHESIS +incdir+@ROOT@/rtl/pkg +incdir+@MUTANT@/eqy_gate @ROOT@/rtl/pkg/imb_pkg.sv @ROOT@/dv/mutants/eqy/trig_round_wrap.sv --top trig_round_wrap
prep -top trig_round_wrap

[strategy sby]
use sby
depth 1
engine smtbmc yices
