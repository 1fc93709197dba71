[tasks]
prove
link
cover
link_cover

[options]
prove: mode prove
link: mode prove
cover: mode cover
cover: depth 24
link_cover: mode cover
link_cover: depth 24

[engines]
prove: abc pdr
link: abc pdr
cover: smtbmc yices
link_cover: smtbmc yices

[script]
prove: read_slang --top kt_fv_eg_reader kt_pkg.sv kt_bm_eg_reader.sv kt_fv_eg_reader.sv
cover: read_slang --top kt_fv_eg_reader kt_pkg.sv kt_bm_eg_reader.sv kt_fv_eg_reader.sv
link: read_slang -D KT_FV_LINK --top kt_fv_eg_reader kt_pkg.sv kt_bm_eg_reader.sv kt_fv_eg_reader.sv
link_cover: read_slang -D KT_FV_LINK --top kt_fv_eg_reader kt_pkg.sv kt_bm_eg_reader.sv kt_fv_eg_reader.sv
prep -top kt_fv_eg_reader

[files]
rtl/common/kt_pkg.sv
rtl/bm/kt_bm_eg_reader.sv
dv/formal/eg_reader/kt_fv_eg_reader.sv
