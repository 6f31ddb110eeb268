[tasks]
owner_bmc
owner_cover

[options]
owner_bmc: mode bmc
owner_bmc: depth 16
owner_bmc: vcd_sim on
owner_cover: mode cover
owner_cover: depth 16

[engines]
owner_bmc: abc bmc3
owner_cover: smtbmc yices

[script]
read_slang -f rtl/jfh_proof.f jfh_gapbuf_prove.sv --top jfh_gapbuf_prove
prep -top jfh_gapbuf_prove
# abc needs every bit defined, and reads past the end of an array are x until mapped here
owner_bmc: memory_map -formal
owner_bmc: techmap t:$shiftx
owner_bmc: opt -fast
owner_bmc: setundef -anyseq

[files]
rtl ../rtl
jfh_gapbuf_prove.sv
