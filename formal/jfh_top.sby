[tasks]
order_bmc
order_cover

[options]
order_bmc: mode bmc
order_bmc: depth 14
order_cover: mode cover
order_cover: depth 14

[engines]
smtbmc boolector

[script]
read_slang -f rtl/jfh_proof.f jfh_top_prove.sv --top jfh_top_prove
prep -top jfh_top_prove

[files]
rtl ../rtl
jfh_top_prove.sv
