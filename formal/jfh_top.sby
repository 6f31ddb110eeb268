[tasks]
order_bmc model
life_bmc model
skew_bmc model
order_prove prove
frame_prove prove

[options]
# order_bmc, life_bmc and skew_bmc only build their models here, and formal/run.sh runs abc on each to its
# depth, because their scenarios are failing assertions that abc reports one by one
model: mode bmc
model: depth 1
order_prove: mode prove
order_prove: depth 4
frame_prove: mode prove
frame_prove: depth 4

[engines]
model: abc bmc3
order_prove: smtbmc yices
frame_prove: smtbmc yices

[script]
order_bmc: read_slang -f rtl/jfh_proof.f -D JFH_SCENE_LIVE jfh_top_prove.sv --top jfh_top_prove
life_bmc: read_slang -f rtl/jfh_proof.f -D JFH_SCRIPT -D JFH_SCENE_DEEP jfh_top_prove.sv --top jfh_top_prove
skew_bmc: read_slang -f rtl/jfh_proof.f -D JFH_SCRIPT -D JFH_SKEW jfh_top_prove.sv --top jfh_top_prove
order_prove: read_slang -f rtl/jfh_proof.f -D JFH_ORDER_PROVE jfh_top_prove.sv --top jfh_top_prove
frame_prove: read_slang -f rtl/jfh_proof.f -D JFH_ORDER_PROVE -D JFH_FRAME_PROVE jfh_top_prove.sv --top jfh_top_prove
prep -top jfh_top_prove
# abc needs every bit defined, and reads past the end of an array are x until mapped here
~prove: memory_map -formal
~prove: techmap t:$shiftx
~prove: opt -fast
~prove: setundef -anyseq

[files]
rtl ../rtl
jfh_top_prove.sv
