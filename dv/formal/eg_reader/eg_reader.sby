[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top kt_fv_eg_reader kt_pkg.sv kt_bm_eg_reader.sv kt_fv_eg_reader.sv
prep -top kt_fv_eg_reader

[files]
rtl/common/kt_pkg.sv
rtl/bm/kt_bm_eg_reader.sv
dv/formal/eg_reader/kt_fv_eg_reader.sv
