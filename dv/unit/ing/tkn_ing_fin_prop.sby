[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
# Check that no logic of the unit reads ing_fin_job_q, so that it reaches
# only ing_cbm_done_job, the output that the properties check
read_slang -I . tkn_rot.v tkn_scr_lfsr.v tkn_ing_pop.v tkn_ing_syn.v tkn_ing.v --top tkn_ing
proc
opt
select -assert-count 1 w:ing_fin_job_q
select -assert-none w:ing_fin_job_q %co1 c:* %i
design -reset

read_slang -I . tkn_rot.v tkn_scr_lfsr.v tkn_ing_pop.v tkn_ing_syn.v tkn_ing.v tkn_ing_fin_prop.sv --top tkn_ing_fin_prop
prep -flatten -top tkn_ing_fin_prop
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include/tkn_defs.vh
rtl/include/tkn_code.vh
rtl/common/tkn_rot.v
rtl/common/tkn_scr_lfsr.v
rtl/ing/tkn_ing_pop.v
rtl/ing/tkn_ing_syn.v
rtl/ing/tkn_ing.v
dv/unit/ing/tkn_ing_fin_prop.sv
