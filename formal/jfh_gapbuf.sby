[tasks]
owner_bmc
owner_cover

[options]
owner_bmc: mode bmc
owner_bmc: depth 16
owner_cover: mode cover
owner_cover: depth 16

[engines]
owner_bmc: smtbmc boolector
owner_cover: smtbmc yices

[script]
read_slang -f rtl/jfh_proof.f jfh_gapbuf_prove.sv --top jfh_gapbuf_prove
prep -top jfh_gapbuf_prove

[files]
rtl ../rtl
jfh_gapbuf_prove.sv
