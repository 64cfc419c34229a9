[tasks]
prove

[options]
prove: mode prove
prove: depth 2
timeout 600

# yices did not finish the induction step within the timeout, bitwuzla takes about two minutes
[engines]
smtbmc bitwuzla

# The pipeline arrays are kept as flops and the locator table as logic, because an SMT array or
# a ROM would be free state in the induction step
[script]
read_slang --no-implicit-memories -D CGF_SMALL -Irtl/include -Irtl/itr --top fv_itr_syn rtl/itr/cgf_itr.v rtl/itr/cgf_itr_state.v rtl/itr/cgf_itr_flip.v dv/formal/itrsyn/fv_itr_syn.sv
prep -top fv_itr_syn
memory_map -rom-only
flatten
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include rtl/include
rtl/itr rtl/itr
dv/formal/itrsyn/fv_itr_syn.sv dv/formal/itrsyn/fv_itr_syn.sv
