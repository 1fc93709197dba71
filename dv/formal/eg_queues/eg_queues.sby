[tasks]
one
two
cover

[options]
one: mode bmc
one: depth 22
two: mode bmc
two: depth 14
cover: mode cover
cover: depth 20

[engines]
one: abc bmc3
two: abc bmc3
cover: smtbmc yices

[script]
one: read_slang -D KT_FV_ONE_QUEUE --top kt_fv_eg_queues kt_pkg.sv kt_ram_1r1w.sv kt_bm_eg_desc_free.sv kt_bm_eg_queues.sv kt_fv_eg_queues.sv
two: read_slang --top kt_fv_eg_queues kt_pkg.sv kt_ram_1r1w.sv kt_bm_eg_desc_free.sv kt_bm_eg_queues.sv kt_fv_eg_queues.sv
cover: read_slang --top kt_fv_eg_queues kt_pkg.sv kt_ram_1r1w.sv kt_bm_eg_desc_free.sv kt_bm_eg_queues.sv kt_fv_eg_queues.sv
prep -top kt_fv_eg_queues

[files]
rtl/common/kt_pkg.sv
rtl/common/kt_ram_1r1w.sv
rtl/bm/kt_bm_eg_desc_free.sv
rtl/bm/kt_bm_eg_queues.sv
dv/formal/eg_queues/kt_fv_eg_queues.sv
