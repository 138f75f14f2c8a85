[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top kz_diag_formal kz_pkg.sv kz_ram_1r1w.sv kz_diag_intake.sv kz_diag_queue.sv kz_diag_record.sv kz_diag.sv kz_diag_props.sv kz_diag_formal.sv
prep -top kz_diag_formal
# a_comp_kind and a_comp_step_range check the context that the sequencer and
# the address generator send with an op, which this harness leaves free, so
# they are checked in simulation only
chformal -remove c:*a_comp_kind c:*a_comp_step_range
select -assert-none c:*a_comp_kind c:*a_comp_step_range

[files]
../../rtl/pkg/kz_pkg.sv
../../rtl/common/kz_assert.svh
../../rtl/common/kz_ram_1r1w.sv
../../rtl/diag/kz_diag_intake.sv
../../rtl/diag/kz_diag_queue.sv
../../rtl/diag/kz_diag_record.sv
../../rtl/diag/kz_diag.sv
kz_diag_props.sv
kz_diag_formal.sv
