[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top kz_diag_queue_formal kz_pkg.sv kz_ram_1r1w.sv kz_diag_queue.sv kz_diag_queue_props.sv kz_diag_queue_formal.sv
prep -top kz_diag_queue_formal

[files]
../../rtl/pkg/kz_pkg.sv
../../rtl/common/kz_assert.svh
../../rtl/common/kz_ram_1r1w.sv
../../rtl/diag/kz_diag_queue.sv
kz_diag_queue_props.sv
kz_diag_queue_formal.sv
