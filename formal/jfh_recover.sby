[tasks]
progress_bmc
progress_cover

[options]
progress_bmc: mode bmc
progress_bmc: depth 60
progress_cover: mode cover
progress_cover: depth 60

[engines]
smtbmc yices

[script]
read_slang -f rtl/jfh_proof.f jfh_recover_prove.sv --top jfh_recover_prove
prep -top jfh_recover_prove

[files]
rtl ../rtl
jfh_recover_prove.sv
