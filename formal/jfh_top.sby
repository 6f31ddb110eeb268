[tasks]
order_bmc
order_prove
scenes

[options]
order_bmc: mode bmc
order_bmc: depth 14
order_bmc: vcd_sim on
order_prove: mode prove
order_prove: depth 4
scenes: mode bmc
scenes: depth 1
scenes: vcd_sim on

[engines]
order_bmc: abc bmc3
order_prove: smtbmc yices
scenes: abc bmc3

[script]
order_bmc: read_slang -f rtl/jfh_proof.f jfh_top_prove.sv --top jfh_top_prove
order_prove: read_slang -f rtl/jfh_proof.f jfh_top_prove.sv --top jfh_top_prove
scenes: read_slang -f rtl/jfh_proof.f -D JFH_NARROW -D JFH_SCENE_ASSERT jfh_top_prove.sv --top jfh_top_prove
prep -top jfh_top_prove
# abc needs every bit defined, and reads past the end of an array are x until mapped here
~order_prove: memory_map -formal
~order_prove: techmap t:$shiftx
~order_prove: opt -fast
~order_prove: setundef -anyseq

[files]
rtl ../rtl
jfh_top_prove.sv
