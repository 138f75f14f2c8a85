[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --single-unit --top kz_seq_formal kz_pkg.sv kz_rtl_assert_off.sv kz_ram_1r1w.sv kz_seq_rom.sv kz_seq_fetch.sv kz_seq.sv kz_rtl_assert_on.sv kz_seq_props.sv kz_seq_formal.sv
prep -top kz_seq_formal

[files]
../../rtl/pkg/kz_pkg.sv
../../rtl/common/kz_assert.svh
../../rtl/common/kz_ram_1r1w.sv
../../rtl/seq/kz_seq_rom.sv
../../rtl/seq/kz_seq_fetch.sv
../../rtl/seq/kz_seq.sv
kz_rtl_assert_off.sv
kz_rtl_assert_on.sv
kz_seq_props.sv
kz_seq_formal.sv
