[tasks]
owner_bmc
owner_cover
owner_prove

[options]
owner_bmc: mode bmc
owner_bmc: depth 16
owner_bmc: vcd_sim on
owner_cover: mode cover
owner_cover: depth 16
owner_prove: mode prove
owner_prove: depth 4

[engines]
owner_bmc: abc bmc3
owner_cover: smtbmc yices
owner_prove: smtbmc yices

[script]
read_slang -f rtl/jfh_proof.f jfh_gapbuf_prove.sv --top jfh_gapbuf_prove
prep -top jfh_gapbuf_prove
# abc needs every bit defined, and reads past the end of an array are x until mapped here
~owner_cover: memory_map -formal
~owner_cover: techmap t:$shiftx
~owner_cover: opt -fast
~owner_cover: setundef -anyseq

[files]
rtl ../rtl
jfh_gapbuf_prove.sv
